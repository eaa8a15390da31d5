module glg_be_arb_flat
  import glg_pkg::*;
#(
    parameter int PART = 0
) (
    input logic clk,
    input logic rst_n,

    // scratchpad lanes, and the cache-side queues of both slices
    input logic [QUADS-1:0] lane_valid,
    output logic [QUADS-1:0] lane_ready,
    input sreq_t [QUADS-1:0] lane_req,
    input logic [SLICES*QUADS-1:0] cache_valid,
    output logic [SLICES*QUADS-1:0] cache_ready,
    input sreq_t [SLICES*QUADS-1:0] cache_req,
    output logic [SLICES-1:0][WAYS-1:0] held_ways,

    // reserved lanes
    input logic [QUADS-1:0] rsv_valid,
    input rsv_req_t [QUADS-1:0] rsv_req,
    output logic [QUADS-1:0] rsv_rsp_valid,
    output rsv_rsp_t [QUADS-1:0] rsv_rsp,

    input grant_t local_grant,

    // data array
    output logic [QUADS-1:0] bank_cmd_valid,
    output bank_cmd_t [QUADS-1:0] bank_cmd,
    output logic [QUADS-1:0] bank_rsv_valid,
    output rsv_req_t [QUADS-1:0] bank_rsv,
    input logic [QUADS-1:0] bank_rd_valid,
    input bank_rd_t [QUADS-1:0] bank_rd,
    input logic [QUADS-1:0] bank_ack_valid,
    input bank_ack_t [QUADS-1:0] bank_ack,
    input logic [QUADS-1:0] bank_rsv_rd_valid,
    input rsv_rsp_t [QUADS-1:0] bank_rsv_rd,
    input logic [QUADS-1:0] bank_rmw_busy,
    input logic [QUADS-1:0][ROW_W-1:0] bank_rmw_row,
    input logic [QUADS-1:0] bank_rmw_wr_ready,
    input logic [QUADS-1:0] bank_scrub_valid,
    input logic [QUADS-1:0][ROW_W-1:0] bank_scrub_row,
    input logic bank_init_done,

    // hand-over
    input logic [WAYS-1:0] handover_ways,

    // responses
    output logic [QUADS-1:0] rrsp_valid,
    input logic [QUADS-1:0] rrsp_ready,
    output rrsp_t [QUADS-1:0] rrsp,
    output logic [QUADS-1:0] wrsp_valid,
    input logic [QUADS-1:0] wrsp_ready,
    output wrsp_t [QUADS-1:0] wrsp,
    output logic [SLICES-1:0][QUADS-1:0] int_rd_valid,
    output bank_rd_t [QUADS-1:0] int_rd,
    output logic [SLICES-1:0][QUADS-1:0] int_ack_valid,
    output bank_ack_t [QUADS-1:0] int_ack,

    // lockstep
    input safe_test_t test,
    output logic arb_error
);

  glg_sreq_if lane[QUADS] ();
  glg_sreq_if cache[SLICES*QUADS] ();
  glg_rsv_lane_if rsv[QUADS] ();
  glg_rsv_rsp_if rsv_out[QUADS] ();
  glg_rrsp_if rsp_rd[QUADS] ();
  glg_wrsp_if rsp_wr[QUADS] ();
  glg_bank_if bank ();

  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    assign lane[q].valid = lane_valid[q];
    assign lane[q].req = lane_req[q];
    assign lane_ready[q] = lane[q].ready;
    assign rsv[q].valid = rsv_valid[q];
    assign rsv[q].req = rsv_req[q];
    assign rsv_rsp_valid[q] = rsv_out[q].valid;
    assign rsv_rsp[q] = rsv_out[q].rsp;
    assign rrsp_valid[q] = rsp_rd[q].valid;
    assign rrsp[q] = rsp_rd[q].rsp;
    assign rsp_rd[q].ready = rrsp_ready[q];
    assign wrsp_valid[q] = rsp_wr[q].valid;
    assign wrsp[q] = rsp_wr[q].rsp;
    assign rsp_wr[q].ready = wrsp_ready[q];
  end

  for (genvar i = 0; i < SLICES * QUADS; i++) begin : g_cache
    assign cache[i].valid = cache_valid[i];
    assign cache[i].req   = cache_req[i];
    assign cache_ready[i] = cache[i].ready;
  end

  assign bank_cmd_valid = bank.cmd_valid;
  assign bank_cmd = bank.cmd;
  assign bank_rsv_valid = bank.rsv_valid;
  assign bank_rsv = bank.rsv;
  assign bank.rd_valid = bank_rd_valid;
  assign bank.rd = bank_rd;
  assign bank.ack_valid = bank_ack_valid;
  assign bank.ack = bank_ack;
  assign bank.rsv_rd_valid = bank_rsv_rd_valid;
  assign bank.rsv_rd = bank_rsv_rd;
  assign bank.rmw_busy = bank_rmw_busy;
  assign bank.rmw_row = bank_rmw_row;
  assign bank.rmw_wr_ready = bank_rmw_wr_ready;
  assign bank.scrub_valid = bank_scrub_valid;
  assign bank.scrub_row = bank_scrub_row;
  assign bank.init_done = bank_init_done;

  glg_be_arb #(
      .PART(PART)
  ) u_be_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .lane         (lane),
      .cache_req    (cache),
      .held_ways    (held_ways),
      .rsv          (rsv),
      .rsv_rsp      (rsv_out),
      .local_grant  (local_grant),
      .bank         (bank),
      .handover_ways(handover_ways),
      .rrsp         (rsp_rd),
      .wrsp         (rsp_wr),
      .int_rd_valid (int_rd_valid),
      .int_rd       (int_rd),
      .int_ack_valid(int_ack_valid),
      .int_ack      (int_ack),
      .test         (test),
      .arb_error    (arb_error)
  );

endmodule
