module glg_tag_chk
  import glg_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  lane_valid,
    input logic  lane_ready,
    input sreq_t lane_req,
    input logic  look_valid,
    input logic  advance,
    input logic  update,
    input logic  init_done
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
  assert property (advance |-> look_valid);

  update_on_advance :
  assert property (update |-> advance && init_done);

  lookup_stalled :
  cover property (look_valid && !advance);

endmodule

bind glg_tag glg_tag_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lane_valid(lane.valid),
    .lane_ready(lane.ready),
    .lane_req(lane.req),
    .look_valid(look_valid),
    .advance(advance),
    .update(update),
    .init_done(init_done)
);
