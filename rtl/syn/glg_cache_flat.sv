module glg_cache_flat
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // partition configuration
    input part_cfg_t part_cfg,
    input logic frame_start,

    // dram-space lane
    input  logic  lane_valid,
    output logic  lane_ready,
    input  sreq_t lane_req,

    // quadrant arbiter side
    output logic [QUADS-1:0] bank_valid,
    input logic [QUADS-1:0] bank_ready,
    output sreq_t [QUADS-1:0] bank_req,
    input logic [QUADS-1:0] int_rd_valid,
    input bank_rd_t [QUADS-1:0] int_rd,
    input logic [QUADS-1:0] int_ack_valid,
    input bank_ack_t [QUADS-1:0] int_ack,
    input logic [WAYS-1:0] held_ways,

    // responses
    output logic  rrsp_valid,
    input  logic  rrsp_ready,
    output rrsp_t rrsp,
    output logic  wrsp_valid,
    input  logic  wrsp_ready,
    output wrsp_t wrsp,

    // dram channel scheduler
    output logic  dram_req_valid,
    input  logic  dram_req_ready,
    output dreq_t dram_req,
    input  logic  dram_rsp_valid,
    input  drsp_t dram_rsp,

    // hand-over, and the walk of the partition's other slice
    output logic [WAYS-1:0] handover_ways,
    input logic drain_busy,
    output logic handover_busy,
    output logic handover_done,
    output logic walk_idle,
    input logic other_walk_idle,

    // partition ratio controller
    input glg_cache_pkg::ratio_e ratio,
    output logic ratio_lookup,
    output logic ratio_miss,

    output event_t evt,
    output logic   init_done
);

  glg_cfg_if cfg ();
  glg_sreq_if lane ();
  glg_sreq_if bank[QUADS] ();
  glg_rrsp_if rsp_rd ();
  glg_wrsp_if rsp_wr ();
  glg_dreq_if dram ();

  // partition 0 fields come from the ports, the rest are never read
  always_comb begin
    cfg.part = '0;
    cfg.part[0] = part_cfg;
    cfg.part_prev = '0;
    cfg.slots = '0;
    cfg.port = '0;
    cfg.frame_parity = 1'b0;
    cfg.dram_enable = '0;
    cfg.dram_timing = '0;
    cfg.scrub_interval = '0;
    cfg.ecc_single_mask = 1'b0;
  end

  assign lane.valid = lane_valid;
  assign lane.req   = lane_req;
  assign lane_ready = lane.ready;

  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    assign bank_valid[q] = bank[q].valid;
    assign bank_req[q]   = bank[q].req;
    assign bank[q].ready = bank_ready[q];
  end

  assign rrsp_valid = rsp_rd.valid;
  assign rrsp = rsp_rd.rsp;
  assign rsp_rd.ready = rrsp_ready;
  assign wrsp_valid = rsp_wr.valid;
  assign wrsp = rsp_wr.rsp;
  assign rsp_wr.ready = wrsp_ready;

  assign dram_req_valid = dram.req_valid;
  assign dram_req = dram.req;
  assign dram.req_ready = dram_req_ready;
  assign dram.rsp_valid = dram_rsp_valid;
  assign dram.rsp = dram_rsp;

  glg_cache #(
      .PART (0),
      .SLICE(0)
  ) u_cache (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .frame_start    (frame_start),
      .lane           (lane),
      .bank_req       (bank),
      .int_rd_valid   (int_rd_valid),
      .int_rd         (int_rd),
      .int_ack_valid  (int_ack_valid),
      .int_ack        (int_ack),
      .held_ways      (held_ways),
      .rrsp           (rsp_rd),
      .wrsp           (rsp_wr),
      .dram           (dram),
      .handover_ways  (handover_ways),
      .drain_busy     (drain_busy),
      .handover_busy  (handover_busy),
      .handover_done  (handover_done),
      .walk_idle      (walk_idle),
      .other_walk_idle(other_walk_idle),
      .ratio          (ratio),
      .ratio_lookup   (ratio_lookup),
      .ratio_miss     (ratio_miss),
      .evt            (evt),
      .init_done      (init_done)
  );

endmodule
