module glg_port_rsv_flat
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    // write address
    input logic awvalid,
    output logic awready,
    input logic [ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [AWUSER_W-1:0] awuser,

    // write data
    input logic wvalid,
    output logic wready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,
    input logic wlast,

    // write response
    output logic bvalid,
    input logic bready,
    output logic [ID_W-1:0] bid,
    output logic [1:0] bresp,

    // read address
    input logic arvalid,
    output logic arready,
    input logic [ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,

    // read data
    output logic rvalid,
    input logic rready,
    output logic [ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,
    output logic [RUSER_W-1:0] ruser,

    // address decode
    output logic map_rd_valid,
    output logic [ADDR_W-1:0] map_rd_addr,
    output logic map_rd_epoch,
    input logic map_rd_out_valid,
    input map_t map_rd_out,
    output logic map_wr_valid,
    output logic [ADDR_W-1:0] map_wr_addr,
    output logic map_wr_epoch,
    input logic map_wr_out_valid,
    input map_t map_wr_out,

    // modes and grants
    input part_cfg_t [NUM_PARTS-1:0] part_cfg,
    input logic frame_parity,
    input grant_t [NUM_PARTS-1:0] grant,
    input logic [NUM_PARTS-1:0] owns_any,

    // reserved sectors
    output logic rsv_rd_valid,
    output logic [PART_W-1:0] rsv_rd_part,
    output logic [QUAD_W-1:0] rsv_rd_quad,
    output rsv_req_t rsv_rd_req,
    output logic rsv_wr_valid,
    output logic [PART_W-1:0] rsv_wr_part,
    output logic [QUAD_W-1:0] rsv_wr_quad,
    output rsv_req_t rsv_wr_req,
    input logic rsv_rsp_valid,
    input rsv_rsp_t rsv_rsp,

    // hand-over and sectors taken
    input logic [NUM_PARTS-1:0][WAYS-1:0] handover_ways,
    output logic rd_sector_take,
    output logic rd_sector_parity,
    output logic wr_sector_take,
    output logic wr_sector_parity,

    // status
    output event_t evt,
    output logic   idle
);

  glg_cfg_if cfg ();
  glg_rsv_port_if rsv_rd ();
  glg_rsv_port_if rsv_wr ();
  glg_rsv_rsp_if rsv_in ();

  // the fields this unit reads come from the ports
  always_comb begin
    cfg.part = part_cfg;
    cfg.part_prev = '0;
    cfg.slots = '0;
    cfg.port = '0;
    cfg.frame_parity = frame_parity;
    cfg.dram_enable = '0;
    cfg.dram_timing = '0;
    cfg.scrub_interval = '0;
    cfg.ecc_single_mask = 1'b0;
  end

  assign rsv_rd_valid = rsv_rd.valid;
  assign rsv_rd_part  = rsv_rd.part;
  assign rsv_rd_quad  = rsv_rd.quad;
  assign rsv_rd_req   = rsv_rd.req;
  assign rsv_wr_valid = rsv_wr.valid;
  assign rsv_wr_part  = rsv_wr.part;
  assign rsv_wr_quad  = rsv_wr.quad;
  assign rsv_wr_req   = rsv_wr.req;
  assign rsv_in.valid = rsv_rsp_valid;
  assign rsv_in.rsp   = rsv_rsp;

  glg_port_rsv #(
      .PORT(0)
  ) u_port_rsv (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .awvalid         (awvalid),
      .awready         (awready),
      .awid            (awid),
      .awaddr          (awaddr),
      .awlen           (awlen),
      .awsize          (awsize),
      .awburst         (awburst),
      .awuser          (awuser),
      .wvalid          (wvalid),
      .wready          (wready),
      .wdata           (wdata),
      .wstrb           (wstrb),
      .wlast           (wlast),
      .bvalid          (bvalid),
      .bready          (bready),
      .bid             (bid),
      .bresp           (bresp),
      .arvalid         (arvalid),
      .arready         (arready),
      .arid            (arid),
      .araddr          (araddr),
      .arlen           (arlen),
      .arsize          (arsize),
      .arburst         (arburst),
      .rvalid          (rvalid),
      .rready          (rready),
      .rid             (rid),
      .rdata           (rdata),
      .rresp           (rresp),
      .rlast           (rlast),
      .ruser           (ruser),
      .map_rd_valid    (map_rd_valid),
      .map_rd_addr     (map_rd_addr),
      .map_rd_epoch    (map_rd_epoch),
      .map_rd_out_valid(map_rd_out_valid),
      .map_rd_out      (map_rd_out),
      .map_wr_valid    (map_wr_valid),
      .map_wr_addr     (map_wr_addr),
      .map_wr_epoch    (map_wr_epoch),
      .map_wr_out_valid(map_wr_out_valid),
      .map_wr_out      (map_wr_out),
      .cfg             (cfg),
      .grant           (grant),
      .owns_any        (owns_any),
      .rsv_rd          (rsv_rd),
      .rsv_wr          (rsv_wr),
      .rsv_rsp         (rsv_in),
      .handover_ways   (handover_ways),
      .rd_sector_take  (rd_sector_take),
      .rd_sector_parity(rd_sector_parity),
      .wr_sector_take  (wr_sector_take),
      .wr_sector_parity(wr_sector_parity),
      .evt             (evt),
      .idle            (idle)
  );

endmodule
