module glg_dram_sched_flat
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // channel configuration
    input logic dram_enable,
    input dram_timing_t dram_timing,

    // partition side
    input  logic  req_valid,
    output logic  req_ready,
    input  dreq_t req,
    input  logic  [PORT_W-1:0] req_port,
    output logic  rsp_valid,
    output drsp_t rsp,

    // phy adapter
    output logic dram_row_valid,
    output dram_row_t dram_row,
    output logic dram_col_valid,
    output dram_col_t dram_col,
    output logic dram_wvalid,
    output logic [DATA_W-1:0] dram_wdata,
    output logic [STRB_W-1:0] dram_wmask,
    output logic [HALVES-1:0] dram_wpoison,
    input logic dram_rvalid,
    input logic [DATA_W-1:0] dram_rdata,
    input logic [HALVES-1:0] dram_rerr,

    // crossbar side
    output logic [NUM_PORTS-1:0] rd_hold
);

  glg_cfg_if cfg ();
  glg_dreq_if dreq ();
  glg_dram_if phy ();

  // channel 0 fields come from the ports, the rest are never read
  always_comb begin
    cfg.part = '0;
    cfg.part_prev = '0;
    cfg.slots = '0;
    cfg.port = '0;
    cfg.frame_parity = 1'b0;
    cfg.dram_enable = '0;
    cfg.dram_enable[0] = dram_enable;
    cfg.dram_timing = '0;
    cfg.dram_timing[0] = dram_timing;
    cfg.scrub_interval = '0;
    cfg.ecc_single_mask = 1'b0;
  end

  assign dreq.req_valid = req_valid;
  assign dreq.req = req;
  assign dreq.req_port = req_port;
  assign req_ready = dreq.req_ready;
  assign rsp_valid = dreq.rsp_valid;
  assign rsp = dreq.rsp;

  assign dram_row_valid = phy.row_valid;
  assign dram_row = phy.row;
  assign dram_col_valid = phy.col_valid;
  assign dram_col = phy.col;
  assign dram_wvalid = phy.wdata_valid;
  assign dram_wdata = phy.wdata;
  assign dram_wmask = phy.wmask;
  assign dram_wpoison = phy.wpoison;
  assign phy.rdata_valid = dram_rvalid;
  assign phy.rdata = dram_rdata;
  assign phy.rerr = dram_rerr;

  glg_dram_sched #(
      .CHAN(0)
  ) u_dram_sched (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .req    (dreq),
      .phy    (phy),
      .rd_hold(rd_hold)
  );

endmodule
