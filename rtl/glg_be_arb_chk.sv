module glg_be_arb_chk
  import glg_pkg::*;
#(
    parameter  int RSP_DEPTH   = 8,
    parameter  int Q           = 0,
    localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic owned,
    input logic lane_valid,
    input logic lane_ready,
    input sreq_t lane_req,
    input logic [SLICES-1:0] cache_ready,
    input logic [SLICES-1:0][WAY_W-1:0] cache_way,
    input logic [SLICES-1:0] cache_pop,
    input logic [SLICES-1:0][WAY_W-1:0] head_way,
    input logic [SLICES-1:0][WAYS-1:0] held_ways,
    input logic [SLICES+2:0] picks,
    input logic [SLICES-1:0] int_rd_valid,
    input logic [SLICES-1:0] int_ack_valid,
    input logic cmd_valid,
    input bank_op_e cmd_op,
    input logic rmw_open,
    input logic rmw_wr_ready,
    input logic rrsp_push,
    input logic rrsp_full,
    input logic wrsp_push,
    input logic wrsp_full,
    input logic rrsp_valid,
    input logic rrsp_ready,
    input rrsp_t rrsp,
    input logic wrsp_valid,
    input logic wrsp_ready,
    input wrsp_t wrsp,
    input logic [RSP_COUNT_W-1:0] rrsp_count,
    input logic [RSP_COUNT_W-1:0] wrsp_count,
    input logic [RSP_COUNT_W-1:0] rd_inflight,
    input logic [RSP_COUNT_W-1:0] wr_inflight,
    input logic inject,
    input logic [SAFE_INDEX_W-1:0] inject_index,
    input logic mismatch
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A $past value in the first cycle after a reset of one cycle still comes from before the
  // reset, so the properties that sample the cycle before are off in that cycle.
  logic past_rst_n;

  always_ff @(posedge clk) begin
    past_rst_n <= rst_n;
  end

  // fault runs raise the lockstep flags on purpose
  bit faults;

  initial faults = $test$plusargs("glg_faults");

  // reserved cycles and initialization
  owned_cycle_free :
  assert property (owned |=> !cmd_valid);

  no_cmd_before_init :
  assert property (!init_done |=> !cmd_valid);

  // rmw write only after the bank is ready for it
  rmw_write_ready :
  assert property (disable iff (!rst_n || !past_rst_n)
      cmd_valid && cmd_op == BANK_RMW_WRITE |-> $past(
      rmw_wr_ready
  ) && $past(
      rmw_open
  ));

  one_pick :
  assert property ($onehot0(picks));

  // an internal result goes to one slice only
  int_rd_one_slice :
  assert property ($onehot0(int_rd_valid));

  int_ack_one_slice :
  assert property ($onehot0(int_ack_valid));

  one_rmw_open :
  assert property (disable iff (!rst_n || !past_rst_n) cmd_valid && cmd_op == BANK_RMW |-> !$past(
      rmw_open
  ));

  // credits keep every response queue from overflowing
  rrsp_no_overflow :
  assert property (rrsp_push |-> !rrsp_full);

  wrsp_no_overflow :
  assert property (wrsp_push |-> !wrsp_full);

  rd_credit_bound :
  assert property (32'(rrsp_count) + 32'(rd_inflight) <= RSP_DEPTH);

  wr_credit_bound :
  assert property (32'(wrsp_count) + 32'(wr_inflight) <= RSP_DEPTH);

  // handshakes
  lane_hold :
  assert property (lane_valid && !lane_ready |=> lane_valid && $stable(lane_req));

  rrsp_hold :
  assert property (rrsp_valid && !rrsp_ready |=> rrsp_valid && $stable(rrsp));

  wrsp_hold :
  assert property (wrsp_valid && !wrsp_ready |=> wrsp_valid && $stable(wrsp));

  // an rmw write takes the first free bank cycle once the bank is ready for it, so an
  // rmw ends within the longest owned run of its quadrant
  rmw_write_first_free :
  assert property (init_done && !owned && rmw_open && rmw_wr_ready |=> cmd_valid
                   && cmd_op == BANK_RMW_WRITE);

  // The delayed copy agrees with its main copy, except in the cycle after a self-test that
  // inverts a bit of this quadrant's part of the ARB vector.
  localparam int VECTOR_W = 33 + ROW_W;
  localparam int FIRST_INDEX = Q * VECTOR_W;

  logic test_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_due <= 1'b0;
    end else begin
      // an index below this quadrant's part wraps far above it
      test_due <= inject && 32'(inject_index) - FIRST_INDEX < VECTOR_W;
    end
  end

  lockstep_match :
  assert property (disable iff (!rst_n || faults) mismatch |-> test_due);

  rmw_write_seen :
  cover property (cmd_valid && cmd_op == BANK_RMW_WRITE);

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    cache_pick_seen :
    cover property (picks[3+s]);

    // a cache access is reported from the cycle after it is taken until it is picked
    taken_access_held :
    assert property (cache_ready[s] |=> held_ways[s][$past(cache_way[s])]);

    picked_access_held :
    assert property (cache_pop[s] |-> held_ways[s][head_way[s]]);

    held_ways_bound :
    assert property ($countones(held_ways[s]) <= 2);

    both_entries_held :
    cover property (held_ways[s] != '0 && !$onehot(held_ways[s]));
  end

endmodule

bind glg_be_arb_quad glg_be_arb_chk #(
    .RSP_DEPTH(RSP_DEPTH),
    .Q(Q)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .owned(owned),
    .lane_valid(lane_valid),
    .lane_ready(lane_ready),
    .lane_req(lane_req),
    .cache_ready(cache_ready),
    .cache_way({cache_req[1].row[ROW_W-1-:WAY_W], cache_req[0].row[ROW_W-1-:WAY_W]}),
    .cache_pop(cache_pop),
    .head_way({cache_cmd[1].row[ROW_W-1-:WAY_W], cache_cmd[0].row[ROW_W-1-:WAY_W]}),
    .held_ways(held_ways),
    .picks({u_pick.pick_cache, u_pick.pick_lane, u_pick.pick_scrub, u_pick.pick_rmw_write}),
    .int_rd_valid(int_rd_valid),
    .int_ack_valid(int_ack_valid),
    .cmd_valid(cmd_valid),
    .cmd_op(cmd.op),
    .rmw_open(u_pick.rmw_open),
    .rmw_wr_ready(rmw_wr_ready),
    .rrsp_push(rrsp_push),
    .rrsp_full(rrsp_full),
    .wrsp_push(wrsp_push),
    .wrsp_full(wrsp_full),
    .rrsp_valid(rrsp_valid),
    .rrsp_ready(rrsp_ready),
    .rrsp(rrsp),
    .wrsp_valid(wrsp_valid),
    .wrsp_ready(wrsp_ready),
    .wrsp(wrsp),
    .rrsp_count(rrsp_count),
    .wrsp_count(wrsp_count),
    .rd_inflight(u_pick.rd_inflight),
    .wr_inflight(u_pick.wr_inflight),
    .inject(inject),
    .inject_index(inject_index),
    .mismatch(mismatch)
);
