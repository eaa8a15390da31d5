module glg_axi_port_flat
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // write address
    input logic awvalid,
    output logic awready,
    input logic [ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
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
    output logic [BUSER_W-1:0] buser,

    // read address
    input logic arvalid,
    output logic arready,
    input logic [ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic [3:0] arcache,

    // read data
    output logic rvalid,
    input logic rready,
    output logic [ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,
    output logic [RUSER_W-1:0] ruser,

    // modes, grants and readiness
    input part_cfg_t [NUM_PARTS-1:0] part_cfg,
    input part_cfg_t [NUM_PARTS-1:0] part_prev,
    input port_cfg_t [NUM_PORTS-1:0] port_cfg,
    input logic frame_parity,
    input grant_t [NUM_PARTS-1:0] grant,
    input logic [NUM_PARTS-1:0] owns_any,
    input logic [NUM_PARTS-1:0][WAYS-1:0] handover_ways,
    output logic [1:0] inflight,
    input logic init_done,

    // best-effort sectors
    output logic  rd_req_valid,
    input  logic  rd_req_ready,
    output sreq_t rd_req,
    output logic  wr_req_valid,
    input  logic  wr_req_ready,
    output sreq_t wr_req,
    input  logic  rrsp_valid,
    output logic  rrsp_ready,
    input  rrsp_t rrsp,
    input  logic  wrsp_valid,
    output logic  wrsp_ready,
    input  wrsp_t wrsp,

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

    // status
    output event_t evt,
    output logic [5:0] rd_bytes,
    output logic [5:0] wr_bytes
);

  glg_cfg_if cfg ();
  glg_sreq_if rd_lane ();
  glg_sreq_if wr_lane ();
  glg_rrsp_if rsp_rd ();
  glg_wrsp_if rsp_wr ();
  glg_rsv_port_if rsv_rd ();
  glg_rsv_port_if rsv_wr ();
  glg_rsv_rsp_if rsv_in ();

  // the fields this port reads come from the ports
  always_comb begin
    cfg.part = part_cfg;
    cfg.part_prev = part_prev;
    cfg.slots = '0;
    cfg.port = port_cfg;
    cfg.frame_parity = frame_parity;
    cfg.dram_enable = '0;
    cfg.dram_timing = '0;
    cfg.scrub_interval = '0;
    cfg.ecc_single_mask = 1'b0;
  end

  assign rd_req_valid = rd_lane.valid;
  assign rd_req = rd_lane.req;
  assign rd_lane.ready = rd_req_ready;
  assign wr_req_valid = wr_lane.valid;
  assign wr_req = wr_lane.req;
  assign wr_lane.ready = wr_req_ready;
  assign rsp_rd.valid = rrsp_valid;
  assign rsp_rd.rsp = rrsp;
  assign rrsp_ready = rsp_rd.ready;
  assign rsp_wr.valid = wrsp_valid;
  assign rsp_wr.rsp = wrsp;
  assign wrsp_ready = rsp_wr.ready;

  assign rsv_rd_valid = rsv_rd.valid;
  assign rsv_rd_part = rsv_rd.part;
  assign rsv_rd_quad = rsv_rd.quad;
  assign rsv_rd_req = rsv_rd.req;
  assign rsv_wr_valid = rsv_wr.valid;
  assign rsv_wr_part = rsv_wr.part;
  assign rsv_wr_quad = rsv_wr.quad;
  assign rsv_wr_req = rsv_wr.req;
  assign rsv_in.valid = rsv_rsp_valid;
  assign rsv_in.rsp = rsv_rsp;

  glg_axi_port #(
      .PORT(0)
  ) u_axi_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .awvalid  (awvalid),
      .awready  (awready),
      .awid     (awid),
      .awaddr   (awaddr),
      .awlen    (awlen),
      .awsize   (awsize),
      .awburst  (awburst),
      .awcache  (awcache),
      .awuser   (awuser),
      .wvalid   (wvalid),
      .wready   (wready),
      .wdata    (wdata),
      .wstrb    (wstrb),
      .wlast    (wlast),
      .bvalid   (bvalid),
      .bready   (bready),
      .bid      (bid),
      .bresp    (bresp),
      .buser    (buser),
      .arvalid  (arvalid),
      .arready  (arready),
      .arid     (arid),
      .araddr   (araddr),
      .arlen    (arlen),
      .arsize   (arsize),
      .arburst  (arburst),
      .arcache  (arcache),
      .rvalid   (rvalid),
      .rready   (rready),
      .rid      (rid),
      .rdata    (rdata),
      .rresp    (rresp),
      .rlast    (rlast),
      .ruser    (ruser),
      .cfg      (cfg),
      .grant    (grant),
      .owns_any (owns_any),
      .handover_ways(handover_ways),
      .inflight (inflight),
      .init_done(init_done),
      .rd_req   (rd_lane),
      .wr_req   (wr_lane),
      .rrsp     (rsp_rd),
      .wrsp     (rsp_wr),
      .rsv_rd   (rsv_rd),
      .rsv_wr   (rsv_wr),
      .rsv_rsp  (rsv_in),
      .evt      (evt),
      .rd_bytes (rd_bytes),
      .wr_bytes (wr_bytes)
  );

endmodule
