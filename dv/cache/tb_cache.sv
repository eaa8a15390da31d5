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

    // dram-space lanes, one per slice
    input logic [SLICES-1:0] in_valid,
    output logic [SLICES-1:0] in_ready,
    input logic [SLICES-1:0][PORT_W-1:0] in_port,
    input logic [SLICES-1:0][TAG_W-1:0] in_tag,
    input logic [SLICES-1:0][1:0] in_kind,
    input logic [SLICES-1:0][AWUSER_W-1:0] in_amo,
    input logic [SLICES-1:0] in_dword,
    input logic [SLICES-1:0] in_alloc,
    input logic [SLICES-1:0] in_accel,
    input logic [SLICES-1:0][DSEC_W-1:0] in_dsec,
    input logic [SLICES-1:0][STRB_W-1:0] in_strb,
    input logic [SLICES-1:0][DATA_W-1:0] in_data,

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

    // responses: the dram side of each slice, then the four quadrants
    output logic  [PART_RSP_SRCS-1:0] rrsp_valid,
    input  logic  [PART_RSP_SRCS-1:0] rrsp_ready,
    output rrsp_t [PART_RSP_SRCS-1:0] rrsp,
    output logic  [PART_RSP_SRCS-1:0] wrsp_valid,
    input  logic  [PART_RSP_SRCS-1:0] wrsp_ready,
    output wrsp_t [PART_RSP_SRCS-1:0] wrsp,

    // monitors
    output logic [SLICES-1:0] mon_dreq_fire,
    output logic [SLICES-1:0] mon_dreq_write,
    output logic [SLICES-1:0][DSEC_W-1:0] mon_dreq_dsec,
    output logic [SLICES-1:0][HALVES-1:0] mon_dreq_poison,
    output logic [QUADS-1:0] mon_bank_fire,
    output sreq_t [QUADS-1:0] mon_bank_req,
    output event_t evt,
    output event_t [SLICES-1:0] chan_evt,
    output logic [SLICES-1:0][NUM_PORTS-1:0] rd_hold,
    output logic [WAYS-1:0] handover_ways,
    output logic handover_busy,
    output logic handover_done,
    output logic cache_init_done,
    output logic bank_init_done,

    // dram model backdoor of the slice named, and status of both
    input logic bd_slice,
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
  glg_sreq_if lane[SLICES] ();
  glg_sreq_if sp_lane[QUADS] ();
  glg_rsv_lane_if rsv_lane[QUADS] ();
  glg_rsv_rsp_if rsv_rsp[QUADS] ();
  glg_rrsp_if sp_rrsp[QUADS] ();
  glg_wrsp_if sp_wrsp[QUADS] ();
  glg_rrsp_if dram_rrsp[SLICES] ();
  glg_wrsp_if dram_wrsp[SLICES] ();
  glg_dram_if phy[SLICES] ();

  // an empty slot table, each entry with its check bit, so that best effort has every cycle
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
      for (int e = 0; e < SLOT_ENTRIES; e++) begin
        cfg.slots[p][e].check = slot_check('0, SLOT_IDX_W'(e));
      end
    end
    for (int c = 0; c < NUM_CHANS; c++) begin
      cfg.dram_enable[c] = dram_enable;
      cfg.dram_timing[c] = timing;
    end
  end

  // lane requests
  for (genvar s = 0; s < SLICES; s++) begin : g_lane
    always_comb begin
      lane[s].req = '0;
      lane[s].req.port = in_port[s];
      lane[s].req.tag = in_tag[s];
      lane[s].req.kind = req_kind_e'(in_kind[s]);
      lane[s].req.amo = amo_op_e'(in_amo[s]);
      lane[s].req.amo_dword = in_dword[s];
      lane[s].req.dram = 1'b1;
      lane[s].req.alloc = in_alloc[s];
      lane[s].req.accel = in_accel[s];
      lane[s].req.part = PART_W'(PART);
      lane[s].req.slice = SLICE_W'(s);
      lane[s].req.dsec = in_dsec[s];
      lane[s].req.strb = in_strb[s];
      lane[s].req.data = in_data[s];
    end
    assign lane[s].valid = in_valid[s];
    assign in_ready[s] = lane[s].ready;

    assign rrsp_valid[s] = dram_rrsp[s].valid;
    assign rrsp[s] = dram_rrsp[s].rsp;
    assign dram_rrsp[s].ready = rrsp_ready[s];
    assign wrsp_valid[s] = dram_wrsp[s].valid;
    assign wrsp[s] = dram_wrsp[s].rsp;
    assign dram_wrsp[s].ready = wrsp_ready[s];
  end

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
    assign rrsp_valid[SLICES+q] = sp_rrsp[q].valid;
    assign rrsp[SLICES+q] = sp_rrsp[q].rsp;
    assign sp_rrsp[q].ready = rrsp_ready[SLICES+q];
    assign wrsp_valid[SLICES+q] = sp_wrsp[q].valid;
    assign wrsp[SLICES+q] = sp_wrsp[q].rsp;
    assign sp_wrsp[q].ready = wrsp_ready[SLICES+q];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  grant_t grant;
  logic [NUM_PORTS-1:0] owns_any;
  logic full_table;
  logic [SAFE_PART_GROUPS-1:0] safety;
  /* verilator lint_on UNUSEDSIGNAL */

  glg_partition #(
      .PART(PART)
  ) u_partition (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .chirp_start(1'b0),
      .frame_start(frame_start),
      .sp_lane(sp_lane),
      .dram_lane(lane),
      .sp_rrsp(sp_rrsp),
      .sp_wrsp(sp_wrsp),
      .dram_rrsp(dram_rrsp),
      .dram_wrsp(dram_wrsp),
      .rsv_lane(rsv_lane),
      .rsv_rsp(rsv_rsp),
      .grant(grant),
      .owns_any(owns_any),
      .full_table(full_table),
      .inflight({2{drain_busy}}),
      .handover_ways(handover_ways),
      .phy(phy),
      .evt(evt),
      .chan_evt(chan_evt),
      .rd_hold(rd_hold),
      .handover_busy(handover_busy),
      .handover_done(handover_done),
      .init_done(cache_init_done),
      .test('0),
      .safety(safety)
  );

  assign bank_init_done = u_partition.bank_init_done;

  // cache heads as the quadrant arbiter takes them, both slices merged
  logic  [SLICES-1:0][QUADS-1:0] head_fire;
  sreq_t [SLICES-1:0][QUADS-1:0] head_req;

  for (genvar s = 0; s < SLICES; s++) begin : g_head
    for (genvar q = 0; q < QUADS; q++) begin : g_quad
      assign head_fire[s][q] = u_partition.cache_req[s*QUADS+q].valid
                            && u_partition.cache_req[s*QUADS+q].ready;
      assign head_req[s][q] = u_partition.cache_req[s*QUADS+q].req;
    end
  end

  always_comb begin
    for (int q = 0; q < QUADS; q++) begin
      mon_bank_fire[q] = head_fire[0][q] || head_fire[1][q];
      mon_bank_req[q]  = head_fire[1][q] ? head_req[1][q] : head_req[0][q];
    end
  end

  // one dram device per channel
  logic [SLICES-1:0][DATA_W-1:0] slice_bd_rdata;
  logic [SLICES-1:0][HALVES-1:0] slice_bd_rpoison;
  logic [SLICES-1:0][HALVES-1:0] slice_bd_rerr;
  logic [SLICES-1:0][31:0] slice_violations;
  logic [SLICES-1:0][7:0] slice_first_violation;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLICES-1:0][63:0] data_cycles;
  logic [SLICES-1:0][63:0] cycle_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < SLICES; s++) begin : g_chan
    assign mon_dreq_fire[s]   = u_partition.dreq[s].req_valid && u_partition.dreq[s].req_ready;
    assign mon_dreq_write[s]  = u_partition.dreq[s].req.write;
    assign mon_dreq_dsec[s]   = u_partition.dreq[s].req.dsec;
    assign mon_dreq_poison[s] = u_partition.dreq[s].req.poison;

    glg_dram_model u_model (
        .clk(clk),
        .rst_n(rst_n),
        .timing(timing),
        .dram_row_valid(phy[s].row_valid),
        .dram_row_cmd(phy[s].row.cmd),
        .dram_row_bank(phy[s].row.bank),
        .dram_row_addr(phy[s].row.row),
        .dram_col_valid(phy[s].col_valid),
        .dram_col_write(phy[s].col.write),
        .dram_col_ap(phy[s].col.auto_pre),
        .dram_col_bank(phy[s].col.bank),
        .dram_col_addr(phy[s].col.col),
        .dram_wvalid(phy[s].wdata_valid),
        .dram_wdata(phy[s].wdata),
        .dram_wmask(phy[s].wmask),
        .dram_wpoison(phy[s].wpoison),
        .dram_rvalid(phy[s].rdata_valid),
        .dram_rdata(phy[s].rdata),
        .dram_rerr(phy[s].rerr),
        .bd_op(bd_slice == 1'(s) ? bd_op : 2'd0),
        .bd_dsec(bd_dsec),
        .bd_data(bd_data),
        .bd_poison(bd_poison),
        .bd_halves(bd_halves),
        .bd_clear(bd_clear),
        .bd_rdata(slice_bd_rdata[s]),
        .bd_rpoison(slice_bd_rpoison[s]),
        .bd_rerr(slice_bd_rerr[s]),
        .violations(slice_violations[s]),
        .first_violation(slice_first_violation[s]),
        .data_cycles(data_cycles[s]),
        .cycle_count(cycle_count[s])
    );
  end

  assign bd_rdata = slice_bd_rdata[bd_slice];
  assign bd_rpoison = slice_bd_rpoison[bd_slice];
  assign bd_rerr = slice_bd_rerr[bd_slice];
  assign violations = slice_violations[0] + slice_violations[1];
  assign first_violation = slice_violations[0] != '0 ? slice_first_violation[0]
                                                     : slice_first_violation[1];

endmodule
