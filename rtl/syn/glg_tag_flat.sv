module glg_tag_flat
  import glg_pkg::*;
  import glg_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic  lane_valid,
    output logic  lane_ready,
    input  sreq_t lane_req,

    input logic walk_valid,
    input logic [SLICE_SET_W-1:0] walk_set,
    input logic [WAY_W-1:0] walk_way,
    output logic walk_ready,
    output logic walk_busy,

    output logic [LINE_W-1:0] r_line,
    output logic move,

    output logic c_valid,
    output logic c_walk,
    output logic [WAY_W-1:0] c_walk_way,
    output sreq_t c_req,
    output logic [LINE_W-1:0] c_line,
    output logic [SEC_W-1:0] c_sector,
    output set_t c_set,
    output logic c_hit,
    output logic [WAYS-1:0] c_hit_way,
    output logic [WAY_W-1:0] c_way,
    input logic c_advance,

    input logic c_write,
    input set_t c_new_set,

    output logic init_done
);

  glg_sreq_if lane ();

  assign lane.valid = lane_valid;
  assign lane.req   = lane_req;
  assign lane_ready = lane.ready;

  glg_tag u_tag (
      .clk       (clk),
      .rst_n     (rst_n),
      .lane      (lane),
      .walk_valid(walk_valid),
      .walk_set  (walk_set),
      .walk_way  (walk_way),
      .walk_ready(walk_ready),
      .walk_busy (walk_busy),
      .r_line    (r_line),
      .move      (move),
      .c_valid   (c_valid),
      .c_walk    (c_walk),
      .c_walk_way(c_walk_way),
      .c_req     (c_req),
      .c_line    (c_line),
      .c_sector  (c_sector),
      .c_set     (c_set),
      .c_hit     (c_hit),
      .c_hit_way (c_hit_way),
      .c_way     (c_way),
      .c_advance (c_advance),
      .c_write   (c_write),
      .c_new_set (c_new_set),
      .init_done (init_done)
  );

endmodule
