module glg_tag_chk
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic lane_valid,
    input logic lane_ready,
    input sreq_t lane_req,
    input logic c_valid,
    input logic c_advance,
    input logic c_write,
    input logic w_write,
    input logic walk_valid,
    input logic [SLICE_SET_W-1:0] walk_set,
    input logic [WAY_W-1:0] walk_way,
    input logic walk_ready,
    input logic init_done
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); lane_held :
  assert property (lane_valid && !lane_ready |=> lane_valid && $stable(lane_req));

  closed_during_init :
  assert property (!init_done |-> !lane_ready);

  init_stays_done :
  assert property (init_done |=> init_done);

  advance_with_request :
  assert property (c_advance |-> c_valid);

  write_on_advance :
  assert property (c_write |-> c_advance && init_done);

  // a held compare stage leaves a bubble in the write stage
  bubble_after_hold :
  assert property (c_valid && !c_advance |=> !w_write);

  // walk steps come from the hand-over unit, which holds each one until it is taken
  walk_step_held :
  assert property (walk_valid && !walk_ready |=> walk_valid && $stable(
      walk_set
  ) && $stable(
      walk_way
  ));

  lookup_stalled :
  cover property (c_valid && !c_advance);

  back_to_back :
  cover property (c_advance ##1 c_advance ##1 c_advance);

endmodule

bind glg_tag glg_tag_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lane_valid(lane.valid),
    .lane_ready(lane.ready),
    .lane_req(lane.req),
    .c_valid(c_valid),
    .c_advance(c_advance),
    .c_write(c_write),
    .w_write(w_write),
    .walk_valid(walk_valid),
    .walk_set(walk_set),
    .walk_way(walk_way),
    .walk_ready(walk_ready),
    .init_done(init_done)
);
