module glg_be_arb
  import glg_pkg::*;
#(
    parameter int PART = 0
) (
    input logic clk,
    input logic rst_n,

    // scratchpad lanes, and the cache-side queues of slice s at s * QUADS + q
    glg_sreq_if.dst lane[QUADS],
    glg_sreq_if.dst cache_req[SLICES*QUADS],

    // ways of each slice's accesses waiting in a quadrant for a bank cycle
    output logic [SLICES-1:0][WAYS-1:0] held_ways,

    // reserved lanes
    glg_rsv_lane_if.dst rsv[QUADS],
    glg_rsv_rsp_if.src rsv_rsp[QUADS],

    // owners of bank cycle now + LOCAL_LEAD
    /* verilator lint_off UNUSEDSIGNAL */
    // only whether a quadrant has an owner matters here, not which port
    input grant_t local_grant,
    /* verilator lint_on UNUSEDSIGNAL */

    // data array
    glg_bank_if.arb bank,

    // scratchpad rows in hand-over
    input logic [WAYS-1:0] handover_ways,

    // responses to ports, and internal results to the cache side
    glg_rrsp_if.src rrsp[QUADS],
    glg_wrsp_if.src wrsp[QUADS],
    output logic [SLICES-1:0][QUADS-1:0] int_rd_valid,
    output bank_rd_t [QUADS-1:0] int_rd,
    output logic [SLICES-1:0][QUADS-1:0] int_ack_valid,
    output bank_ack_t [QUADS-1:0] int_ack,

    // lockstep self-test and error
    input safe_test_t test,
    output logic arb_error
);

  // self-test request
  /* verilator lint_off UNUSEDSIGNAL */
  // the quadrant field selects the ownership test only
  safe_test_t test_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic inject;
  logic [QUADS-1:0] mismatch;
  logic [QUADS-1:0][SLICES-1:0][WAYS-1:0] quad_held_ways;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_q <= '0;
    end else begin
      test_q <= test;
    end
  end

  assign inject = safe_test_hit(test_q, SAFE_TEST_COMPARE, SAFE_ARB, PART_W'(PART));

  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    logic lane_valid;
    logic lane_ready;
    sreq_t lane_req;
    logic [SLICES-1:0] cache_valid;
    logic [SLICES-1:0] cache_ready;
    sreq_t [SLICES-1:0] cache_sreq;
    logic [SLICES-1:0] quad_int_rd_valid;
    logic [SLICES-1:0] quad_int_ack_valid;
    logic rrsp_valid;
    logic rrsp_ready;
    rrsp_t rrsp_data;
    logic wrsp_valid;
    logic wrsp_ready;
    wrsp_t wrsp_data;

    assign lane_valid = lane[q].valid;
    assign lane_req = lane[q].req;
    assign lane[q].ready = lane_ready;

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      assign cache_valid[s] = cache_req[s*QUADS+q].valid;
      assign cache_sreq[s] = cache_req[s*QUADS+q].req;
      assign cache_req[s*QUADS+q].ready = cache_ready[s];
      assign int_rd_valid[s][q] = quad_int_rd_valid[s];
      assign int_ack_valid[s][q] = quad_int_ack_valid[s];
    end

    assign rrsp[q].valid = rrsp_valid;
    assign rrsp[q].rsp = rrsp_data;
    assign rrsp_ready = rrsp[q].ready;
    assign wrsp[q].valid = wrsp_valid;
    assign wrsp[q].rsp = wrsp_data;
    assign wrsp_ready = wrsp[q].ready;

    // reserved lanes pass straight through, already registered by the crossbar
    assign bank.rsv_valid[q] = rsv[q].valid;
    assign bank.rsv[q] = rsv[q].req;
    assign rsv_rsp[q].valid = bank.rsv_rd_valid[q];
    assign rsv_rsp[q].rsp = bank.rsv_rd[q];

    glg_be_arb_quad #(
        .Q(q)
    ) u_quad (
        .clk(clk),
        .rst_n(rst_n),
        .init_done(bank.init_done),
        .owned(local_grant.valid[q]),
        .handover_ways(handover_ways),
        .lane_valid(lane_valid),
        .lane_req(lane_req),
        .lane_ready(lane_ready),
        .cache_valid(cache_valid),
        .cache_req(cache_sreq),
        .cache_ready(cache_ready),
        .held_ways(quad_held_ways[q]),
        .cmd_valid(bank.cmd_valid[q]),
        .cmd(bank.cmd[q]),
        .rmw_wr_ready(bank.rmw_wr_ready[q]),
        .scrub_valid(bank.scrub_valid[q]),
        .scrub_row(bank.scrub_row[q]),
        .rd_valid(bank.rd_valid[q]),
        .rd(bank.rd[q]),
        .ack_valid(bank.ack_valid[q]),
        .ack(bank.ack[q]),
        .rrsp_valid(rrsp_valid),
        .rrsp(rrsp_data),
        .rrsp_ready(rrsp_ready),
        .wrsp_valid(wrsp_valid),
        .wrsp(wrsp_data),
        .wrsp_ready(wrsp_ready),
        .int_rd_valid(quad_int_rd_valid),
        .int_rd(int_rd[q]),
        .int_ack_valid(quad_int_ack_valid),
        .int_ack(int_ack[q]),
        .inject(inject),
        .inject_index(test_q.index),
        .mismatch(mismatch[q])
    );
  end

  always_comb begin
    held_ways = '0;
    for (int q = 0; q < QUADS; q++) begin
      held_ways |= quad_held_ways[q];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arb_error <= 1'b0;
    end else begin
      arb_error <= |mismatch;
    end
  end

endmodule
