module glg_partition_flat
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // modes
    input part_cfg_t [NUM_PARTS-1:0] part_cfg,
    input part_cfg_t [NUM_PARTS-1:0] part_prev,
    input slot_entry_t [NUM_PARTS-1:0][SLOT_ENTRIES-1:0] slots,
    input port_cfg_t [NUM_PORTS-1:0] port_cfg,
    input logic frame_parity,
    input logic [NUM_CHANS-1:0] dram_enable,
    input dram_timing_t [NUM_CHANS-1:0] dram_timing,
    input logic [23:0] scrub_interval,
    input logic ecc_single_mask,
    input logic chirp_start,
    input logic frame_start,

    // best-effort lanes and responses
    input  logic  [ QUADS-1:0] sp_lane_valid,
    output logic  [ QUADS-1:0] sp_lane_ready,
    input  sreq_t [ QUADS-1:0] sp_lane_req,
    input  logic  [SLICES-1:0] dram_lane_valid,
    output logic  [SLICES-1:0] dram_lane_ready,
    input  sreq_t [SLICES-1:0] dram_lane_req,
    output logic  [ QUADS-1:0] sp_rrsp_valid,
    input  logic  [ QUADS-1:0] sp_rrsp_ready,
    output rrsp_t [ QUADS-1:0] sp_rrsp,
    output logic  [ QUADS-1:0] sp_wrsp_valid,
    input  logic  [ QUADS-1:0] sp_wrsp_ready,
    output wrsp_t [ QUADS-1:0] sp_wrsp,
    output logic  [SLICES-1:0] dram_rrsp_valid,
    input  logic  [SLICES-1:0] dram_rrsp_ready,
    output rrsp_t [SLICES-1:0] dram_rrsp,
    output logic  [SLICES-1:0] dram_wrsp_valid,
    input  logic  [SLICES-1:0] dram_wrsp_ready,
    output wrsp_t [SLICES-1:0] dram_wrsp,

    // reserved lanes and returns
    input logic [QUADS-1:0] rsv_lane_valid,
    input rsv_req_t [QUADS-1:0] rsv_lane_req,
    output logic [QUADS-1:0] rsv_rsp_valid,
    output rsv_rsp_t [QUADS-1:0] rsv_rsp,

    // grant broadcast
    output grant_t grant,
    output logic [NUM_PORTS-1:0] owns_any,
    output logic full_table,
    input logic [1:0] inflight,
    output logic [WAYS-1:0] handover_ways,

    // dram channels, one per slice
    output logic [SLICES-1:0] dram_row_valid,
    output dram_row_t [SLICES-1:0] dram_row,
    output logic [SLICES-1:0] dram_col_valid,
    output dram_col_t [SLICES-1:0] dram_col,
    output logic [SLICES-1:0] dram_wvalid,
    output logic [SLICES-1:0][DATA_W-1:0] dram_wdata,
    output logic [SLICES-1:0][STRB_W-1:0] dram_wmask,
    output logic [SLICES-1:0][HALVES-1:0] dram_wpoison,
    input logic [SLICES-1:0] dram_rvalid,
    input logic [SLICES-1:0][DATA_W-1:0] dram_rdata,
    input logic [SLICES-1:0][HALVES-1:0] dram_rerr,
    output logic [SLICES-1:0][NUM_PORTS-1:0] rd_hold,

    // status
    output event_t evt,
    output event_t [SLICES-1:0] chan_evt,
    output logic handover_busy,
    output logic handover_done,
    output logic init_done,

    // lockstep errors and self-test
    input safe_test_t test,
    output logic [SAFE_PART_GROUPS-1:0] safety
);

  glg_cfg_if cfg ();
  glg_sreq_if s_lane[QUADS] ();
  glg_sreq_if d_lane[SLICES] ();
  glg_rrsp_if s_rrsp[QUADS] ();
  glg_wrsp_if s_wrsp[QUADS] ();
  glg_rrsp_if d_rrsp[SLICES] ();
  glg_wrsp_if d_wrsp[SLICES] ();
  glg_rsv_lane_if r_lane[QUADS] ();
  glg_rsv_rsp_if r_rsp[QUADS] ();
  glg_dram_if phy[SLICES] ();

  always_comb begin
    cfg.part = part_cfg;
    cfg.part_prev = part_prev;
    cfg.slots = slots;
    cfg.port = port_cfg;
    cfg.frame_parity = frame_parity;
    cfg.dram_enable = dram_enable;
    cfg.dram_timing = dram_timing;
    cfg.scrub_interval = scrub_interval;
    cfg.ecc_single_mask = ecc_single_mask;
  end

  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    assign s_lane[q].valid = sp_lane_valid[q];
    assign s_lane[q].req = sp_lane_req[q];
    assign sp_lane_ready[q] = s_lane[q].ready;
    assign sp_rrsp_valid[q] = s_rrsp[q].valid;
    assign sp_rrsp[q] = s_rrsp[q].rsp;
    assign s_rrsp[q].ready = sp_rrsp_ready[q];
    assign sp_wrsp_valid[q] = s_wrsp[q].valid;
    assign sp_wrsp[q] = s_wrsp[q].rsp;
    assign s_wrsp[q].ready = sp_wrsp_ready[q];
    assign r_lane[q].valid = rsv_lane_valid[q];
    assign r_lane[q].req = rsv_lane_req[q];
    assign rsv_rsp_valid[q] = r_rsp[q].valid;
    assign rsv_rsp[q] = r_rsp[q].rsp;
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    assign d_lane[s].valid = dram_lane_valid[s];
    assign d_lane[s].req = dram_lane_req[s];
    assign dram_lane_ready[s] = d_lane[s].ready;
    assign dram_rrsp_valid[s] = d_rrsp[s].valid;
    assign dram_rrsp[s] = d_rrsp[s].rsp;
    assign d_rrsp[s].ready = dram_rrsp_ready[s];
    assign dram_wrsp_valid[s] = d_wrsp[s].valid;
    assign dram_wrsp[s] = d_wrsp[s].rsp;
    assign d_wrsp[s].ready = dram_wrsp_ready[s];

    assign dram_row_valid[s] = phy[s].row_valid;
    assign dram_row[s] = phy[s].row;
    assign dram_col_valid[s] = phy[s].col_valid;
    assign dram_col[s] = phy[s].col;
    assign dram_wvalid[s] = phy[s].wdata_valid;
    assign dram_wdata[s] = phy[s].wdata;
    assign dram_wmask[s] = phy[s].wmask;
    assign dram_wpoison[s] = phy[s].wpoison;
    assign phy[s].rdata_valid = dram_rvalid[s];
    assign phy[s].rdata = dram_rdata[s];
    assign phy[s].rerr = dram_rerr[s];
  end

  glg_partition #(
      .PART(0)
  ) u_partition (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .chirp_start  (chirp_start),
      .frame_start  (frame_start),
      .sp_lane      (s_lane),
      .dram_lane    (d_lane),
      .sp_rrsp      (s_rrsp),
      .sp_wrsp      (s_wrsp),
      .dram_rrsp    (d_rrsp),
      .dram_wrsp    (d_wrsp),
      .rsv_lane     (r_lane),
      .rsv_rsp      (r_rsp),
      .grant        (grant),
      .owns_any     (owns_any),
      .full_table   (full_table),
      .inflight     (inflight),
      .handover_ways(handover_ways),
      .phy          (phy),
      .rd_hold      (rd_hold),
      .evt          (evt),
      .chan_evt     (chan_evt),
      .handover_busy(handover_busy),
      .handover_done(handover_done),
      .init_done    (init_done),
      .test         (test),
      .safety       (safety)
  );

endmodule
