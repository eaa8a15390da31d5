module tb_bank
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [23:0] scrub_interval,
    input grant_t local_grant,
    input logic [WAYS-1:0] handover_ways,

    // best-effort lanes, and the cache-side queues of slice s at s * QUADS + q
    input logic [QUADS-1:0] lane_valid,
    input sreq_t [QUADS-1:0] lane_req,
    output logic [QUADS-1:0] lane_ready,
    input logic [SLICES*QUADS-1:0] cache_valid,
    input sreq_t [SLICES*QUADS-1:0] cache_req,
    output logic [SLICES*QUADS-1:0] cache_ready,

    // reserved lanes
    input logic [QUADS-1:0] rsv_valid,
    input rsv_req_t [QUADS-1:0] rsv_req,
    output logic [QUADS-1:0] rsv_rsp_valid,
    output rsv_rsp_t [QUADS-1:0] rsv_rsp,

    // responses
    output logic [QUADS-1:0] rrsp_valid,
    output rrsp_t [QUADS-1:0] rrsp,
    input logic [QUADS-1:0] rrsp_ready,
    output logic [QUADS-1:0] wrsp_valid,
    output wrsp_t [QUADS-1:0] wrsp,
    input logic [QUADS-1:0] wrsp_ready,
    output logic [SLICES-1:0][QUADS-1:0] int_rd_valid,
    output bank_rd_t [QUADS-1:0] int_rd,
    output logic [SLICES-1:0][QUADS-1:0] int_ack_valid,
    output bank_ack_t [QUADS-1:0] int_ack,

    // bank interface, for the monitor
    output logic [QUADS-1:0] mon_cmd_valid,
    output bank_cmd_t [QUADS-1:0] mon_cmd,
    output logic [QUADS-1:0] mon_rsv_valid,
    output logic [QUADS-1:0] mon_rd_valid,
    output logic [QUADS-1:0] mon_ack_valid,
    output logic [QUADS-1:0] mon_rmw_busy,
    output logic [QUADS-1:0] mon_scrub_valid,

    output event_t evt,
    output logic   init_done,

    // ownership check, with the self-test input
    input safe_test_t bank_test,
    output logic owner_error,

    // lockstep self-test and error
    input  safe_test_t test,
    output logic       arb_error
);

  glg_cfg_if cfg ();
  glg_bank_if bus ();
  glg_sreq_if lane[QUADS] ();
  glg_sreq_if cache[SLICES*QUADS] ();
  glg_rsv_lane_if rsv[QUADS] ();
  glg_rsv_rsp_if rsv_ret[QUADS] ();
  glg_rrsp_if rrsp_bus[QUADS] ();
  glg_wrsp_if wrsp_bus[QUADS] ();

  assign cfg.part = '0;
  assign cfg.part_prev = '0;
  assign cfg.slots = '0;
  assign cfg.port = '0;
  assign cfg.frame_parity = 1'b0;
  assign cfg.dram_enable = '0;
  assign cfg.dram_timing = '0;
  assign cfg.scrub_interval = scrub_interval;
  assign cfg.ecc_single_mask = 1'b0;

  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    assign lane[q].valid = lane_valid[q];
    assign lane[q].req = lane_req[q];
    assign lane_ready[q] = lane[q].ready;
    assign rsv[q].valid = rsv_valid[q];
    assign rsv[q].req = rsv_req[q];
    assign rsv_rsp_valid[q] = rsv_ret[q].valid;
    assign rsv_rsp[q] = rsv_ret[q].rsp;
    assign rrsp_valid[q] = rrsp_bus[q].valid;
    assign rrsp[q] = rrsp_bus[q].rsp;
    assign rrsp_bus[q].ready = rrsp_ready[q];
    assign wrsp_valid[q] = wrsp_bus[q].valid;
    assign wrsp[q] = wrsp_bus[q].rsp;
    assign wrsp_bus[q].ready = wrsp_ready[q];
  end

  for (genvar i = 0; i < SLICES * QUADS; i++) begin : g_cache
    assign cache[i].valid = cache_valid[i];
    assign cache[i].req   = cache_req[i];
    assign cache_ready[i] = cache[i].ready;
  end

  glg_be_arb #(
      .PART(1)
  ) u_be_arb (
      .clk(clk),
      .rst_n(rst_n),
      .lane(lane),
      .cache_req(cache),
      .held_ways(),
      .rsv(rsv),
      .rsv_rsp(rsv_ret),
      .local_grant(local_grant),
      .handover_ways(handover_ways),
      .bank(bus),
      .rrsp(rrsp_bus),
      .wrsp(wrsp_bus),
      .int_rd_valid(int_rd_valid),
      .int_rd(int_rd),
      .int_ack_valid(int_ack_valid),
      .int_ack(int_ack),
      .test(test),
      .arb_error(arb_error)
  );

  glg_bank #(
      .PART(1)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .bus(bus),
      .evt(evt),
      .local_grant(local_grant),
      .test(bank_test),
      .owner_error(owner_error)
  );

  assign mon_cmd_valid = bus.cmd_valid;
  assign mon_cmd = bus.cmd;
  assign mon_rsv_valid = bus.rsv_valid;
  assign mon_rd_valid = bus.rd_valid;
  assign mon_ack_valid = bus.ack_valid;
  assign mon_rmw_busy = bus.rmw_busy;
  assign mon_scrub_valid = bus.scrub_valid;
  assign init_done = bus.init_done;

endmodule
