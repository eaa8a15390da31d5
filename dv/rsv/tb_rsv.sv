module tb_rsv
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    // modes
    input logic frame_parity,
    input logic [NUM_PARTS*SLOT_IDX_W-1:0] slot_len_m1,
    input logic [NUM_PARTS*SLOT_DUR_W-1:0] slot_dur_m1,
    input logic [NUM_PARTS*$bits(cube_cfg_t)-1:0] cube_flat,
    input logic [NUM_PARTS*$bits(cube_cfg_t)-1:0] cube_prev_flat,

    // axi
    input logic awvalid,
    output logic awready,
    input logic [ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [AWUSER_W-1:0] awuser,
    input logic wvalid,
    output logic wready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,
    input logic wlast,
    output logic bvalid,
    input logic bready,
    output logic [ID_W-1:0] bid,
    output logic [1:0] bresp,
    input logic arvalid,
    output logic arready,
    input logic [ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    output logic rvalid,
    input logic rready,
    output logic [ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,
    output logic [RUSER_W-1:0] ruser,

    // decode stage handed to the testbench and its result
    output logic map_rd_pre_valid,
    output logic [ADDR_W-1:0] map_rd_pre_addr,
    output logic map_rd_pre_epoch,
    input logic map_rd_dec_decerr,
    input logic map_rd_dec_dram,
    input logic [PART_W-1:0] map_rd_dec_part,
    input logic [QUAD_W-1:0] map_rd_dec_quad,
    input logic [ROW_W-1:0] map_rd_dec_row,
    output logic map_wr_pre_valid,
    output logic [ADDR_W-1:0] map_wr_pre_addr,
    output logic map_wr_pre_epoch,
    input logic map_wr_dec_decerr,
    input logic map_wr_dec_dram,
    input logic [PART_W-1:0] map_wr_dec_part,
    input logic [QUAD_W-1:0] map_wr_dec_quad,
    input logic [ROW_W-1:0] map_wr_dec_row,

    // grants
    input logic [NUM_PARTS*$bits(grant_t)-1:0] grant_flat,
    input logic [NUM_PARTS-1:0] owns_any,

    // reserved sectors
    output logic rsv_rd_valid,
    output logic [PART_W-1:0] rsv_rd_part,
    output logic [QUAD_W-1:0] rsv_rd_quad,
    output logic rsv_rd_write,
    output logic [PORT_W-1:0] rsv_rd_port,
    output logic [ROW_W-1:0] rsv_rd_row,
    output logic rsv_wr_valid,
    output logic [PART_W-1:0] rsv_wr_part,
    output logic [QUAD_W-1:0] rsv_wr_quad,
    output logic rsv_wr_write,
    output logic [PORT_W-1:0] rsv_wr_port,
    output logic [ROW_W-1:0] rsv_wr_row,
    output logic [GRANULES-1:0] rsv_wr_gmask,
    output logic [DATA_W-1:0] rsv_wr_data,
    input logic rsv_rsp_valid,
    input logic rsv_rsp_poison,
    input logic [DATA_W-1:0] rsv_rsp_data,

    // status
    output logic [PORT_ERR_COUNT_W-1:0] evt_decerr,
    output logic [PORT_ERR_COUNT_W-1:0] evt_slverr,
    output logic evt_rsv_conflict,
    output logic evt_rsv_late,
    output logic evt_rsv_nogrant,
    output logic [ADDR_W-1:0] evt_addr,
    output logic idle
);

  localparam int PORT = 1;

  glg_cfg_if cfg ();
  glg_rsv_port_if rsv_rd ();
  glg_rsv_port_if rsv_wr ();
  glg_rsv_rsp_if rsv_rsp ();

  logic map_rd_valid;
  logic [ADDR_W-1:0] map_rd_addr;
  logic map_rd_epoch;
  logic map_wr_valid;
  logic [ADDR_W-1:0] map_wr_addr;
  logic map_wr_epoch;
  logic map_rd_out_valid;
  map_t map_rd_out;
  logic map_wr_out_valid;
  map_t map_wr_out;
  grant_t [NUM_PARTS-1:0] grant;
  event_t evt;

  // modes
  always_comb begin
    cfg.part = '0;
    cfg.part_prev = '0;
    for (int k = 0; k < NUM_PARTS; k++) begin
      cfg.part[k].split = 5'd16;
      cfg.part[k].slot_len_m1 = slot_len_m1[k*SLOT_IDX_W+:SLOT_IDX_W];
      cfg.part[k].slot_dur_m1 = slot_dur_m1[k*SLOT_DUR_W+:SLOT_DUR_W];
      cfg.part[k].cube = cube_flat[k*$bits(cube_cfg_t)+:$bits(cube_cfg_t)];
      cfg.part_prev[k] = cfg.part[k];
      cfg.part_prev[k].cube = cube_prev_flat[k*$bits(cube_cfg_t)+:$bits(cube_cfg_t)];
    end
    cfg.slots = '0;
    cfg.port = '0;
    cfg.port[PORT].reserved = 1'b1;
    cfg.frame_parity = frame_parity;
    cfg.dram_enable = '0;
    cfg.dram_timing = '0;
    cfg.scrub_interval = '0;
    cfg.ecc_single_mask = 1'b0;
  end

  assign grant = grant_flat;

`ifdef RSV_REAL_MAP
  // the shipped cube map, with the testbench decode kept for the reference model
  glg_cube_map u_map_rd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .in_valid(map_rd_valid),
      .in_addr(map_rd_addr),
      .in_epoch(map_rd_epoch),
      .out_valid(map_rd_out_valid),
      .out(map_rd_out)
  );

  glg_cube_map u_map_wr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .in_valid(map_wr_valid),
      .in_addr(map_wr_addr),
      .in_epoch(map_wr_epoch),
      .out_valid(map_wr_out_valid),
      .out(map_wr_out)
  );

  assign map_rd_pre_valid = 1'b0;
  assign map_rd_pre_addr  = '0;
  assign map_rd_pre_epoch = 1'b0;
  assign map_wr_pre_valid = 1'b0;
  assign map_wr_pre_addr  = '0;
  assign map_wr_pre_epoch = 1'b0;
`else
  // cube map stand-in: two stages here, the decode in the testbench, one more stage
  logic [1:0] rd_stage_valid;
  logic [ADDR_W-1:0] rd_stage_addr[2];
  logic [1:0] rd_stage_epoch;
  logic [1:0] wr_stage_valid;
  logic [ADDR_W-1:0] wr_stage_addr[2];
  logic [1:0] wr_stage_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_stage_valid   <= '0;
      wr_stage_valid   <= '0;
      map_rd_out_valid <= 1'b0;
      map_wr_out_valid <= 1'b0;
    end else begin
      rd_stage_valid   <= {rd_stage_valid[0], map_rd_valid};
      wr_stage_valid   <= {wr_stage_valid[0], map_wr_valid};
      map_rd_out_valid <= rd_stage_valid[1];
      map_wr_out_valid <= wr_stage_valid[1];
    end
    rd_stage_addr[0] <= map_rd_addr;
    rd_stage_addr[1] <= rd_stage_addr[0];
    rd_stage_epoch <= {rd_stage_epoch[0], map_rd_epoch};
    wr_stage_addr[0] <= map_wr_addr;
    wr_stage_addr[1] <= wr_stage_addr[0];
    wr_stage_epoch <= {wr_stage_epoch[0], map_wr_epoch};
    map_rd_out <= '{
        decerr: map_rd_dec_decerr,
        dram: map_rd_dec_dram,
        part: map_rd_dec_part,
        quad: map_rd_dec_quad,
        row: map_rd_dec_row,
        dsec: '0
    };
    map_wr_out <= '{
        decerr: map_wr_dec_decerr,
        dram: map_wr_dec_dram,
        part: map_wr_dec_part,
        quad: map_wr_dec_quad,
        row: map_wr_dec_row,
        dsec: '0
    };
  end

  assign map_rd_pre_valid = rd_stage_valid[1];
  assign map_rd_pre_addr  = rd_stage_addr[1];
  assign map_rd_pre_epoch = rd_stage_epoch[1];
  assign map_wr_pre_valid = wr_stage_valid[1];
  assign map_wr_pre_addr  = wr_stage_addr[1];
  assign map_wr_pre_epoch = wr_stage_epoch[1];
`endif

  glg_port_rsv #(
      .PORT(PORT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .awvalid(awvalid),
      .awready(awready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awuser(awuser),
      .wvalid(wvalid),
      .wready(wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .bvalid(bvalid),
      .bready(bready),
      .bid(bid),
      .bresp(bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .rvalid(rvalid),
      .rready(rready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .ruser(ruser),
      .map_rd_valid(map_rd_valid),
      .map_rd_addr(map_rd_addr),
      .map_rd_epoch(map_rd_epoch),
      .map_rd_out_valid(map_rd_out_valid),
      .map_rd_out(map_rd_out),
      .map_wr_valid(map_wr_valid),
      .map_wr_addr(map_wr_addr),
      .map_wr_epoch(map_wr_epoch),
      .map_wr_out_valid(map_wr_out_valid),
      .map_wr_out(map_wr_out),
      .cfg(cfg),
      .grant(grant),
      .owns_any(owns_any),
      .rsv_rd(rsv_rd),
      .rsv_wr(rsv_wr),
      .rsv_rsp(rsv_rsp),
      .handover_ways('0),
      .rd_sector_take(),
      .rd_sector_parity(),
      .wr_sector_take(),
      .wr_sector_parity(),
      .evt(evt),
      .idle(idle)
  );

  assign rsv_rd_valid = rsv_rd.valid;
  assign rsv_rd_part = rsv_rd.part;
  assign rsv_rd_quad = rsv_rd.quad;
  assign rsv_rd_write = rsv_rd.req.write;
  assign rsv_rd_port = rsv_rd.req.port;
  assign rsv_rd_row = rsv_rd.req.row;
  assign rsv_wr_valid = rsv_wr.valid;
  assign rsv_wr_part = rsv_wr.part;
  assign rsv_wr_quad = rsv_wr.quad;
  assign rsv_wr_write = rsv_wr.req.write;
  assign rsv_wr_port = rsv_wr.req.port;
  assign rsv_wr_row = rsv_wr.req.row;
  assign rsv_wr_gmask = rsv_wr.req.gmask;
  assign rsv_wr_data = rsv_wr.req.data;

  assign rsv_rsp.valid = rsv_rsp_valid;
  assign rsv_rsp.rsp = '{port: PORT_W'(PORT), poison: rsv_rsp_poison, data: rsv_rsp_data};

  assign evt_decerr = evt.decerr;
  assign evt_slverr = evt.slverr;
  assign evt_rsv_conflict = evt.rsv_conflict;
  assign evt_rsv_late = evt.rsv_late;
  assign evt_rsv_nogrant = evt.rsv_nogrant;
  assign evt_addr = evt.addr;

endmodule
