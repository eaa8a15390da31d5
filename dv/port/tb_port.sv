module tb_port
  import glg_pkg::*;
#(
    parameter int PORT = 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // modes
    input logic cfg_reserved,
    input logic cfg_accel,
    input logic cfg_frame_parity,
    input logic [NUM_PARTS-1:0][4:0] cfg_split,

    // cube layout of every partition, as far as a dram cube needs it
    input logic [3:0] cfg_cube_bins_log2,
    input logic [3:0] cfg_cube_chirps_log2,
    input logic [8:0] cfg_cube_chans,
    input logic cfg_cube_elem8,
    input logic cfg_cube_compress,
    input logic cfg_cube_elem8_prev,
    input logic cfg_cube_compress_prev,
    input logic [ADDR_W-1:DRAM_TILE_LOG2] cfg_cube_dram_base,
    input logic [2:0] cfg_cube_tile_r_log2,
    input logic [2:0] cfg_cube_tile_c_log2,
    input logic [2:0] cfg_cube_tile_v_log2,

    // axi4 subordinate
    input logic s_axi_awvalid,
    output logic s_axi_awready,
    input logic [ID_W-1:0] s_axi_awid,
    input logic [ADDR_W-1:0] s_axi_awaddr,
    input logic [7:0] s_axi_awlen,
    input logic [2:0] s_axi_awsize,
    input logic [1:0] s_axi_awburst,
    input logic [3:0] s_axi_awcache,
    input logic [AWUSER_W-1:0] s_axi_awuser,
    input logic s_axi_wvalid,
    output logic s_axi_wready,
    input logic [DATA_W-1:0] s_axi_wdata,
    input logic [STRB_W-1:0] s_axi_wstrb,
    input logic s_axi_wlast,
    output logic s_axi_bvalid,
    input logic s_axi_bready,
    output logic [ID_W-1:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    output logic [BUSER_W-1:0] s_axi_buser,
    input logic s_axi_arvalid,
    output logic s_axi_arready,
    input logic [ID_W-1:0] s_axi_arid,
    input logic [ADDR_W-1:0] s_axi_araddr,
    input logic [7:0] s_axi_arlen,
    input logic [2:0] s_axi_arsize,
    input logic [1:0] s_axi_arburst,
    input logic [3:0] s_axi_arcache,
    output logic s_axi_rvalid,
    input logic s_axi_rready,
    output logic [ID_W-1:0] s_axi_rid,
    output logic [DATA_W-1:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic s_axi_rlast,
    output logic [RUSER_W-1:0] s_axi_ruser,

    // sector requests, one stream per direction
    output logic rd_req_valid,
    input logic rd_req_ready,
    output logic rd_req_internal,
    output logic [PORT_W-1:0] rd_req_port,
    output logic [TAG_W-1:0] rd_req_tag,
    output logic [1:0] rd_req_kind,
    output logic [AWUSER_W-1:0] rd_req_amo,
    output logic rd_req_amo_dword,
    output logic rd_req_dram,
    output logic rd_req_alloc,
    output logic rd_req_accel,
    output logic [PART_W-1:0] rd_req_part,
    output logic [SLICE_W-1:0] rd_req_slice,
    output logic [QUAD_W-1:0] rd_req_quad,
    output logic [ROW_W-1:0] rd_req_row,
    output logic [DSEC_W-1:0] rd_req_dsec,
    output logic [STRB_W-1:0] rd_req_strb,
    output logic [DATA_W-1:0] rd_req_data,

    output logic wr_req_valid,
    input logic wr_req_ready,
    output logic wr_req_internal,
    output logic [PORT_W-1:0] wr_req_port,
    output logic [TAG_W-1:0] wr_req_tag,
    output logic [1:0] wr_req_kind,
    output logic [AWUSER_W-1:0] wr_req_amo,
    output logic wr_req_amo_dword,
    output logic wr_req_dram,
    output logic wr_req_alloc,
    output logic wr_req_accel,
    output logic [PART_W-1:0] wr_req_part,
    output logic [SLICE_W-1:0] wr_req_slice,
    output logic [QUAD_W-1:0] wr_req_quad,
    output logic [ROW_W-1:0] wr_req_row,
    output logic [DSEC_W-1:0] wr_req_dsec,
    output logic [STRB_W-1:0] wr_req_strb,
    output logic [DATA_W-1:0] wr_req_data,

    // sector responses
    input logic rrsp_valid,
    output logic rrsp_ready,
    input logic [TAG_W-1:0] rrsp_tag,
    input logic rrsp_err,
    input logic [HALVES-1:0] rrsp_poison,
    input logic [DATA_W-1:0] rrsp_data,
    input logic wrsp_valid,
    output logic wrsp_ready,
    input logic [TAG_W-1:0] wrsp_tag,
    input logic wrsp_err,
    input logic [BUSER_W-1:0] wrsp_old,

    // status
    output logic [PORT_ERR_COUNT_W-1:0] evt_decerr,
    output logic [PORT_ERR_COUNT_W-1:0] evt_slverr,
    output logic [ADDR_W-1:0] evt_addr,
    output logic [5:0] rd_bytes,
    output logic [5:0] wr_bytes,
    output logic [1:0] inflight
);

  glg_cfg_if cfg ();
  glg_sreq_if rd_req ();
  glg_sreq_if wr_req ();
  glg_rrsp_if rrsp ();
  glg_wrsp_if wrsp ();
  glg_rsv_port_if rsv_rd ();
  glg_rsv_port_if rsv_wr ();
  glg_rsv_rsp_if rsv_rsp ();
  event_t evt;
  part_cfg_t [NUM_PARTS-1:0] part;
  part_cfg_t [NUM_PARTS-1:0] part_prev;

  // modes: scratchpad split and one dram cube layout for every partition
  always_comb begin
    for (int k = 0; k < NUM_PARTS; k++) begin
      part[k] = '0;
      part[k].split = cfg_split[k];
      part[k].cube.bins_log2 = cfg_cube_bins_log2;
      part[k].cube.chirps_log2 = cfg_cube_chirps_log2;
      part[k].cube.chans = cfg_cube_chans;
      part[k].cube.elem8 = cfg_cube_elem8;
      part[k].cube.compress = cfg_cube_compress;
      part[k].cube.dram_base = cfg_cube_dram_base;
      part[k].cube.tile_r_log2 = cfg_cube_tile_r_log2;
      part[k].cube.tile_c_log2 = cfg_cube_tile_c_log2;
      part[k].cube.tile_v_log2 = cfg_cube_tile_v_log2;
      part_prev[k] = part[k];
      part_prev[k].cube.elem8 = cfg_cube_elem8_prev;
      part_prev[k].cube.compress = cfg_cube_compress_prev;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].reserved = (p == PORT) && cfg_reserved;
      cfg.port[p].accel = (p == PORT) && cfg_accel;
    end
  end

  assign cfg.part = part;
  assign cfg.part_prev = part_prev;
  assign cfg.slots = '0;
  assign cfg.frame_parity = cfg_frame_parity;
  assign cfg.dram_enable = '0;
  assign cfg.dram_timing = '0;
  assign cfg.scrub_interval = '0;
  assign cfg.ecc_single_mask = 1'b0;

  glg_axi_port #(
      .PORT(PORT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .awid(s_axi_awid),
      .awaddr(s_axi_awaddr),
      .awlen(s_axi_awlen),
      .awsize(s_axi_awsize),
      .awburst(s_axi_awburst),
      .awcache(s_axi_awcache),
      .awuser(s_axi_awuser),
      .wvalid(s_axi_wvalid),
      .wready(s_axi_wready),
      .wdata(s_axi_wdata),
      .wstrb(s_axi_wstrb),
      .wlast(s_axi_wlast),
      .bvalid(s_axi_bvalid),
      .bready(s_axi_bready),
      .bid(s_axi_bid),
      .bresp(s_axi_bresp),
      .buser(s_axi_buser),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .arid(s_axi_arid),
      .araddr(s_axi_araddr),
      .arlen(s_axi_arlen),
      .arsize(s_axi_arsize),
      .arburst(s_axi_arburst),
      .arcache(s_axi_arcache),
      .rvalid(s_axi_rvalid),
      .rready(s_axi_rready),
      .rid(s_axi_rid),
      .rdata(s_axi_rdata),
      .rresp(s_axi_rresp),
      .rlast(s_axi_rlast),
      .ruser(s_axi_ruser),
      .cfg(cfg),
      .grant('0),
      .owns_any('0),
      .handover_ways('0),
      .init_done(init_done),
      .rd_req(rd_req),
      .wr_req(wr_req),
      .rrsp(rrsp),
      .wrsp(wrsp),
      .rsv_rd(rsv_rd),
      .rsv_wr(rsv_wr),
      .rsv_rsp(rsv_rsp),
      .inflight(inflight),
      .evt(evt),
      .rd_bytes(rd_bytes),
      .wr_bytes(wr_bytes)
  );

  // partition side, flat
  assign rd_req_valid = rd_req.valid;
  assign rd_req.ready = rd_req_ready;
  assign rd_req_internal = rd_req.req.internal;
  assign rd_req_port = rd_req.req.port;
  assign rd_req_tag = rd_req.req.tag;
  assign rd_req_kind = rd_req.req.kind;
  assign rd_req_amo = rd_req.req.amo;
  assign rd_req_amo_dword = rd_req.req.amo_dword;
  assign rd_req_dram = rd_req.req.dram;
  assign rd_req_alloc = rd_req.req.alloc;
  assign rd_req_accel = rd_req.req.accel;
  assign rd_req_part = rd_req.req.part;
  assign rd_req_slice = rd_req.req.slice;
  assign rd_req_quad = rd_req.req.quad;
  assign rd_req_row = rd_req.req.row;
  assign rd_req_dsec = rd_req.req.dsec;
  assign rd_req_strb = rd_req.req.strb;
  assign rd_req_data = rd_req.req.data;

  assign wr_req_valid = wr_req.valid;
  assign wr_req.ready = wr_req_ready;
  assign wr_req_internal = wr_req.req.internal;
  assign wr_req_port = wr_req.req.port;
  assign wr_req_tag = wr_req.req.tag;
  assign wr_req_kind = wr_req.req.kind;
  assign wr_req_amo = wr_req.req.amo;
  assign wr_req_amo_dword = wr_req.req.amo_dword;
  assign wr_req_dram = wr_req.req.dram;
  assign wr_req_alloc = wr_req.req.alloc;
  assign wr_req_accel = wr_req.req.accel;
  assign wr_req_part = wr_req.req.part;
  assign wr_req_slice = wr_req.req.slice;
  assign wr_req_quad = wr_req.req.quad;
  assign wr_req_row = wr_req.req.row;
  assign wr_req_dsec = wr_req.req.dsec;
  assign wr_req_strb = wr_req.req.strb;
  assign wr_req_data = wr_req.req.data;

  assign rrsp.valid = rrsp_valid;
  assign rrsp_ready = rrsp.ready;
  assign rrsp.rsp.port = PORT_W'(PORT);
  assign rrsp.rsp.tag = rrsp_tag;
  assign rrsp.rsp.err = rrsp_err;
  assign rrsp.rsp.poison = rrsp_poison;
  assign rrsp.rsp.data = rrsp_data;
  assign wrsp.valid = wrsp_valid;
  assign wrsp_ready = wrsp.ready;
  assign wrsp.rsp.port = PORT_W'(PORT);
  assign wrsp.rsp.tag = wrsp_tag;
  assign wrsp.rsp.err = wrsp_err;
  assign wrsp.rsp.old = wrsp_old;

  // no reserved traffic in this bench
  assign rsv_rsp.valid = 1'b0;
  assign rsv_rsp.rsp = '0;

  assign evt_decerr = evt.decerr;
  assign evt_slverr = evt.slverr;
  assign evt_addr = evt.addr;

endmodule
