module glg_port_inflight_chk
  import glg_pkg::*;
#(
    parameter int DONE_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic parity,
    input logic ar_bind,
    input logic [AXI_LEN_W-1:0] ar_len,
    input logic aw_bind,
    input logic [AXI_LEN_W-1:0] aw_len,
    input logic [1:0][INFLIGHT_W-1:0] count,
    input logic [1:0][DONE_W-1:0] done_count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [1:0][INFLIGHT_W+1:0] added;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      added[e] = (INFLIGHT_W + 2)'(count[e]);
      if (ar_bind && parity == 1'($unsigned(e))) begin
        added[e] += (INFLIGHT_W + 2)'(ar_len) + 1'b1;
      end
      if (aw_bind && parity == 1'($unsigned(e))) begin
        added[e] += (INFLIGHT_W + 2)'(aw_len) + 1'b1;
      end
    end
  end

  // counts never wrap
  parity0_no_underflow :
  assert property (added[0] >= (INFLIGHT_W + 2)'(done_count[0]));
  parity1_no_underflow :
  assert property (added[1] >= (INFLIGHT_W + 2)'(done_count[1]));
  parity0_no_overflow :
  assert property (added[0][INFLIGHT_W+1:INFLIGHT_W] == '0);
  parity1_no_overflow :
  assert property (added[1][INFLIGHT_W+1:INFLIGHT_W] == '0);

  // bursts of two frames in flight at once
  both_parities :
  cover property (count[0] != '0 && count[1] != '0);

endmodule

bind glg_port_inflight glg_port_inflight_chk #(
    .DONE_W(DONE_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .parity(parity),
    .ar_bind(ar_bind),
    .ar_len(ar_len),
    .aw_bind(aw_bind),
    .aw_len(aw_len),
    .count(count),
    .done_count(done_count)
);
