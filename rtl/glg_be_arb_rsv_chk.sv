module glg_be_arb_rsv_chk
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [WAYS-1:0] handover_ways,
    input logic [QUADS-1:0] rsv_valid,
    input rsv_req_t [QUADS-1:0] rsv,
    input logic arb_error
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  bit faults;

  initial faults = $test$plusargs("glg_faults");

  // the ports refuse reserved sectors to ways the cache still holds
  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    rsv_not_handover :
    assert property (rsv_valid[q] |-> !handover_ways[rsv[q].row[ROW_W-1-:WAY_W]]);
  end

  // no quadrant arbiter disagrees with its copy
  arb_error_low :
  assert property (disable iff (!rst_n || faults) !arb_error);

endmodule

bind glg_be_arb glg_be_arb_rsv_chk u_rsv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .handover_ways(handover_ways),
    .rsv_valid(bank.rsv_valid),
    .rsv(bank.rsv),
    .arb_error(arb_error)
);
