module glg_dram_response_chk (
    input logic clk,
    input logic rst_n,
    input logic rd_issue,
    input logic tag_full,
    input logic rdata_valid,
    input logic tag_empty,
    input logic fwd_pend,
    input logic fwd_full
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // tag and forward buffers
  a_tag_room :
  assert property (rd_issue |-> !tag_full);
  a_tag_known :
  assert property (rdata_valid |-> !tag_empty);
  a_forward_room :
  assert property (fwd_pend |-> !fwd_full);

endmodule

bind glg_dram_response glg_dram_response_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rd_issue(rd_issue),
    .tag_full(tag_full),
    .rdata_valid(rdata_valid),
    .tag_empty(tag_empty),
    .fwd_pend(fwd_pend),
    .fwd_full(fwd_full)
);
