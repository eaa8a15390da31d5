module glg_dram_tb
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input dram_timing_t timing,

    // requester
    input logic req_valid,
    output logic req_ready,
    input logic req_write,
    input logic [DSEC_W-1:0] req_dsec,
    input logic [DRAM_TAG_W-1:0] req_tag,
    input logic [STRB_W-1:0] req_mask,
    input logic [HALVES-1:0] req_poison,
    input logic [DATA_W-1:0] req_data,
    input logic [PORT_W-1:0] req_port,
    output logic [NUM_PORTS-1:0] rd_hold,
    output logic rsp_valid,
    output logic [DRAM_TAG_W-1:0] rsp_tag,
    output logic [HALVES-1:0] rsp_err,
    output logic [DATA_W-1:0] rsp_data,

    // channel pins, for monitors
    output logic dram_row_valid,
    output logic [1:0] dram_row_cmd,
    output logic [DRAM_BANK_W-1:0] dram_row_bank,
    output logic [DRAM_ROW_W-1:0] dram_row_addr,
    output logic dram_col_valid,
    output logic dram_col_write,
    output logic dram_col_ap,
    output logic [DRAM_BANK_W-1:0] dram_col_bank,
    output logic [DRAM_COL_W-1:0] dram_col_addr,

    // model backdoor and status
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
    output logic [7:0] first_violation,
    output logic [63:0] data_cycles,
    output logic [63:0] cycle_count
);

  glg_cfg_if cfg ();
  glg_dreq_if dreq ();
  glg_dram_if phy ();

  always_comb begin
    cfg.part = '0;
    cfg.part_prev = '0;
    cfg.slots = '0;
    cfg.port = '0;
    cfg.frame_parity = 1'b0;
    cfg.scrub_interval = '0;
    cfg.ecc_single_mask = 1'b0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      cfg.dram_enable[p] = enable;
      cfg.dram_timing[p] = timing;
    end
  end

  assign dreq.req_valid = req_valid;
  assign dreq.req.write = req_write;
  assign dreq.req.dsec = req_dsec;
  assign dreq.req.tag = req_tag;
  assign dreq.req.mask = req_mask;
  assign dreq.req.poison = req_poison;
  assign dreq.req.data = req_data;
  assign dreq.req_port = req_port;
  assign req_ready = dreq.req_ready;
  assign rsp_valid = dreq.rsp_valid;
  assign rsp_tag = dreq.rsp.tag;
  assign rsp_err = dreq.rsp.err;
  assign rsp_data = dreq.rsp.data;

  glg_dram_sched #(
      .CHAN(0)
  ) u_sched (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .req    (dreq),
      .phy    (phy),
      .rd_hold(rd_hold)
  );

  assign dram_row_valid = phy.row_valid;
  assign dram_row_cmd = phy.row.cmd;
  assign dram_row_bank = phy.row.bank;
  assign dram_row_addr = phy.row.row;
  assign dram_col_valid = phy.col_valid;
  assign dram_col_write = phy.col.write;
  assign dram_col_ap = phy.col.auto_pre;
  assign dram_col_bank = phy.col.bank;
  assign dram_col_addr = phy.col.col;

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
