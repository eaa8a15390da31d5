module glg_be_arb_rsv_chk
  import glg_pkg::*;
#(
    parameter int PART = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [WAYS-1:0] handover_ways,
    input logic [QUADS-1:0] rsv_valid,
    input rsv_req_t [QUADS-1:0] rsv,
    input safe_test_t test,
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

  // No quadrant arbiter disagrees with its copy. A self-test of a bit of the ARB vector is
  // reported three cycles after the request reaches the arbiters.
  localparam int VECTOR_W = QUADS * (33 + ROW_W);
  localparam int TEST_REPORT_DELAY = 3;

  logic [TEST_REPORT_DELAY-1:0] test_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_due <= '0;
    end else begin
      test_due <= {
        test_due[TEST_REPORT_DELAY-2:0],
        safe_test_hit(
            test, SAFE_TEST_COMPARE, SAFE_ARB, PART_W'(PART)
        ) && 32'(test.index) < VECTOR_W
      };
    end
  end

  arb_error_low :
  assert property (disable iff (!rst_n || faults) arb_error |-> test_due[TEST_REPORT_DELAY-1]);

endmodule

bind glg_be_arb glg_be_arb_rsv_chk #(
    .PART(PART)
) u_rsv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .handover_ways(handover_ways),
    .rsv_valid(bank.rsv_valid),
    .rsv(bank.rsv),
    .test(test),
    .arb_error(arb_error)
);
