module tb_cache
  import glg_pkg::*;
#(
    localparam int PART = 1
) (
    input logic clk,
    input logic rst_n,
    input logic dram_enable,
    input dram_timing_t timing,
    input logic [4:0] split,
    input logic [WAYS-1:0] cpu_mask,
    input logic [WAYS-1:0] acc_mask,
    input logic frame_start,
    input logic drain_busy,
    input logic ratio_en,
    input logic [7:0] thr_low,
    input logic [7:0] thr_high,
    input logic [15:0] interval,

    // dram-space lane
    input logic in_valid,
    output logic in_ready,
    input logic [PORT_W-1:0] in_port,
    input logic [TAG_W-1:0] in_tag,
    input logic [1:0] in_kind,
    input logic [AWUSER_W-1:0] in_amo,
    input logic in_dword,
    input logic in_alloc,
    input logic in_accel,
    input logic [DSEC_W-1:0] in_dsec,
    input logic [STRB_W-1:0] in_strb,
    input logic [DATA_W-1:0] in_data,

    // scratchpad lane, steered to the quadrant named
    input logic sp_valid,
    output logic sp_ready,
    input logic [QUAD_W-1:0] sp_quad,
    input logic [PORT_W-1:0] sp_port,
    input logic [TAG_W-1:0] sp_tag,
    input logic [1:0] sp_kind,
    input logic [ROW_W-1:0] sp_row,
    input logic [STRB_W-1:0] sp_strb,
    input logic [DATA_W-1:0] sp_data,

    // responses: the dram side, then the four quadrants
    output logic  [QUADS:0] rrsp_valid,
    input  logic  [QUADS:0] rrsp_ready,
    output rrsp_t [QUADS:0] rrsp,
    output logic  [QUADS:0] wrsp_valid,
    input  logic  [QUADS:0] wrsp_ready,
    output wrsp_t [QUADS:0] wrsp,

    // monitors
    output logic mon_dreq_fire,
    output logic mon_dreq_write,
    output logic [DSEC_W-1:0] mon_dreq_dsec,
    output logic [HALVES-1:0] mon_dreq_poison,
    output logic [QUADS-1:0] mon_bank_fire,
    output sreq_t [QUADS-1:0] mon_bank_req,
    output event_t evt,
    output logic [WAYS-1:0] handover_ways,
    output logic handover_busy,
    output logic handover_done,
    output logic cache_init_done,
    output logic bank_init_done,

    // dram model backdoor and status
    input logic [1:0] bd_op,
    input logic [DSEC_W-1:0] bd_dsec,
    input logic [DATA_W-1:0] bd_data,
    input logic [HALVES-1:0] bd_poison,
    input logic [HALVES-1:0] bd_halves,
    input logic bd_clear,
    output logic [DATA_W-1:0] bd_rdata,
    output logic [HALVES-1:0] bd_rpoison,
    output logic [HALVES-1:0] bd_rerr,
    output logic [31:0] violations,
    output logic [7:0] first_violation
);

  glg_cfg_if cfg ();
  glg_sreq_if lane ();
  glg_sreq_if sp_lane[QUADS] ();
  glg_sreq_if cache_req[QUADS] ();
  glg_rsv_lane_if rsv_lane[QUADS] ();
  glg_rsv_rsp_if rsv_rsp[QUADS] ();
  glg_rrsp_if sp_rrsp[QUADS] ();
  glg_wrsp_if sp_wrsp[QUADS] ();
  glg_rrsp_if dram_rrsp ();
  glg_wrsp_if dram_wrsp ();
  glg_bank_if bank_bus ();
  glg_dreq_if dreq ();
  glg_dram_if phy ();

  logic [QUADS-1:0] int_rd_valid;
  bank_rd_t [QUADS-1:0] int_rd;
  logic [QUADS-1:0] int_ack_valid;
  bank_ack_t [QUADS-1:0] int_ack;
  event_t bank_evt;
  event_t cache_evt;
  logic [63:0] data_cycles;
  logic [63:0] cycle_count;

  always_comb begin
    cfg.part = '0;
    cfg.part_prev = '0;
    cfg.slots = '0;
    cfg.port = '0;
    cfg.frame_parity = 1'b0;
    cfg.scrub_interval = '0;
    cfg.ecc_single_mask = 1'b0;
    cfg.part[PART].split = split;
    cfg.part[PART].cpu_mask = cpu_mask;
    cfg.part[PART].acc_mask = acc_mask;
    cfg.part[PART].ratio_en = ratio_en;
    cfg.part[PART].thr_low = thr_low;
    cfg.part[PART].thr_high = thr_high;
    cfg.part[PART].interval = interval;
    for (int p = 0; p < NUM_PARTS; p++) begin
      cfg.dram_enable[p] = dram_enable;
      cfg.dram_timing[p] = timing;
    end
  end

  // lane request
  always_comb begin
    lane.req = '0;
    lane.req.port = in_port;
    lane.req.tag = in_tag;
    lane.req.kind = req_kind_e'(in_kind);
    lane.req.amo = amo_op_e'(in_amo);
    lane.req.amo_dword = in_dword;
    lane.req.dram = 1'b1;
    lane.req.alloc = in_alloc;
    lane.req.accel = in_accel;
    lane.req.part = PART_W'(PART);
    lane.req.dsec = in_dsec;
    lane.req.strb = in_strb;
    lane.req.data = in_data;
  end
  assign lane.valid = in_valid;
  assign in_ready   = lane.ready;

  // scratchpad lanes; no reserved traffic
  logic [QUADS-1:0] sp_lane_ready;

  assign sp_ready = sp_lane_ready[sp_quad];

  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    always_comb begin
      sp_lane[q].req = '0;
      sp_lane[q].req.port = sp_port;
      sp_lane[q].req.tag = sp_tag;
      sp_lane[q].req.kind = req_kind_e'(sp_kind);
      sp_lane[q].req.part = PART_W'(PART);
      sp_lane[q].req.quad = QUAD_W'(q);
      sp_lane[q].req.row = sp_row;
      sp_lane[q].req.strb = sp_strb;
      sp_lane[q].req.data = sp_data;
    end
    assign sp_lane[q].valid = sp_valid && sp_quad == QUAD_W'(q);
    assign sp_lane_ready[q] = sp_lane[q].ready;
    assign rsv_lane[q].valid = 1'b0;
    assign rsv_lane[q].req = '0;
    assign rrsp_valid[q+1] = sp_rrsp[q].valid;
    assign rrsp[q+1] = sp_rrsp[q].rsp;
    assign sp_rrsp[q].ready = rrsp_ready[q+1];
    assign wrsp_valid[q+1] = sp_wrsp[q].valid;
    assign wrsp[q+1] = sp_wrsp[q].rsp;
    assign sp_wrsp[q].ready = wrsp_ready[q+1];
    assign mon_bank_fire[q] = cache_req[q].valid && cache_req[q].ready;
    assign mon_bank_req[q] = cache_req[q].req;
  end

  assign rrsp_valid[0] = dram_rrsp.valid;
  assign rrsp[0] = dram_rrsp.rsp;
  assign dram_rrsp.ready = rrsp_ready[0];
  assign wrsp_valid[0] = dram_wrsp.valid;
  assign wrsp[0] = dram_wrsp.rsp;
  assign dram_wrsp.ready = wrsp_ready[0];

  logic arb_error;

  glg_be_arb #(
      .PART(PART)
  ) u_be_arb (
      .clk(clk),
      .rst_n(rst_n),
      .lane(sp_lane),
      .cache_req(cache_req),
      .rsv(rsv_lane),
      .rsv_rsp(rsv_rsp),
      .local_grant('0),
      .bank(bank_bus),
      .handover_ways(handover_ways),
      .rrsp(sp_rrsp),
      .wrsp(sp_wrsp),
      .int_rd_valid(int_rd_valid),
      .int_rd(int_rd),
      .int_ack_valid(int_ack_valid),
      .int_ack(int_ack),
      .test('0),
      .arb_error(arb_error)
  );

  glg_bank #(
      .PART(PART)
  ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .bus  (bank_bus),
      .evt  (bank_evt)
  );

  glg_cache #(
      .PART(PART)
  ) u_cache (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .frame_start(frame_start),
      .lane(lane),
      .bank_req(cache_req),
      .int_rd_valid(int_rd_valid),
      .int_rd(int_rd),
      .int_ack_valid(int_ack_valid),
      .int_ack(int_ack),
      .rrsp(dram_rrsp),
      .wrsp(dram_wrsp),
      .dram(dreq),
      .handover_ways(handover_ways),
      .drain_busy(drain_busy),
      .handover_busy(handover_busy),
      .handover_done(handover_done),
      .evt(cache_evt),
      .init_done(cache_init_done)
  );

  assign bank_init_done = bank_bus.init_done;
  assign evt = cache_evt;

  glg_dram_sched #(
      .PART(PART)
  ) u_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .req  (dreq),
      .phy  (phy)
  );

  assign mon_dreq_fire   = dreq.req_valid && dreq.req_ready;
  assign mon_dreq_write  = dreq.req.write;
  assign mon_dreq_dsec   = dreq.req.dsec;
  assign mon_dreq_poison = dreq.req.poison;

  glg_dram_model u_model (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .dram_row_valid(phy.row_valid),
      .dram_row_cmd(phy.row.cmd),
      .dram_row_bank(phy.row.bank),
      .dram_row_addr(phy.row.row),
      .dram_col_valid(phy.col_valid),
      .dram_col_write(phy.col.write),
      .dram_col_ap(phy.col.auto_pre),
      .dram_col_bank(phy.col.bank),
      .dram_col_addr(phy.col.col),
      .dram_wvalid(phy.wdata_valid),
      .dram_wdata(phy.wdata),
      .dram_wmask(phy.wmask),
      .dram_wpoison(phy.wpoison),
      .dram_rvalid(phy.rdata_valid),
      .dram_rdata(phy.rdata),
      .dram_rerr(phy.rerr),
      .bd_op(bd_op),
      .bd_dsec(bd_dsec),
      .bd_data(bd_data),
      .bd_poison(bd_poison),
      .bd_halves(bd_halves),
      .bd_clear(bd_clear),
      .bd_rdata(bd_rdata),
      .bd_rpoison(bd_rpoison),
      .bd_rerr(bd_rerr),
      .violations(violations),
      .first_violation(first_violation),
      .data_cycles(data_cycles),
      .cycle_count(cycle_count)
  );

endmodule
