module glg_axi_port
  import glg_pkg::*;
#(
    parameter int PORT = 0
) (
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
    glg_cfg_if.unit cfg,
    input grant_t [NUM_PARTS-1:0] grant,
    input logic [NUM_PARTS-1:0] owns_any,
    input logic [NUM_PARTS-1:0][WAYS-1:0] handover_ways,
    input logic init_done,

    // best-effort sectors
    glg_sreq_if.src rd_req,
    glg_sreq_if.src wr_req,
    glg_rrsp_if.dst rrsp,
    glg_wrsp_if.dst wrsp,

    // reserved sectors
    glg_rsv_port_if.src rsv_rd,
    glg_rsv_port_if.src rsv_wr,
    glg_rsv_rsp_if.dst  rsv_rsp,

    // sectors in flight per frame parity
    output logic [1:0] inflight,

    // status
    output event_t evt,
    output logic [5:0] rd_bytes,
    output logic [5:0] wr_bytes
);

  localparam int unsigned TRACK_DEPTH = 32;
  localparam logic [2:0] MAX_SIZE = 3'(SECTOR_LOG2);
  localparam int TRACK_COUNT_W = $clog2(TRACK_DEPTH + 1);

  typedef struct packed {
    logic [2:0] size;
    logic [SECTOR_LOG2-1:0] offset;
    logic fixed;
  } rd_track_t;

  // class and intake control
  logic mode_rsv;
  logic want_rsv;
  logic want_rsv_prev;
  logic live;
  logic accept;
  logic be_idle;
  logic rsv_idle;
  logic old_idle;
  logic be_accept;
  logic rsv_accept;

  // best-effort engine
  logic be_awready;
  logic be_wready;
  logic be_bvalid;
  logic [ID_W-1:0] be_bid;
  logic [1:0] be_bresp;
  logic [BUSER_W-1:0] be_buser;
  logic be_arready;
  logic be_rvalid;
  logic [ID_W-1:0] be_rid;
  logic [DATA_W-1:0] be_rdata;
  logic [1:0] be_rresp;
  logic be_rlast;
  logic [RUSER_W-1:0] be_ruser;
  logic [5:0] be_rbytes;
  logic be_map_rd_valid;
  logic [ADDR_W-1:0] be_map_rd_addr;
  logic be_map_rd_epoch;
  logic be_map_wr_valid;
  logic [ADDR_W-1:0] be_map_wr_addr;
  logic be_map_wr_epoch;
  event_t be_evt;
  logic [BE_DONE_N-1:0] be_done;
  logic [BE_DONE_N-1:0] be_done_parity;

  // reserved engine
  logic rsv_awready;
  logic rsv_wready;
  logic rsv_bvalid;
  logic [ID_W-1:0] rsv_bid;
  logic [1:0] rsv_bresp;
  logic rsv_arready;
  logic rsv_rvalid;
  logic [ID_W-1:0] rsv_rid;
  logic [DATA_W-1:0] rsv_rdata;
  logic [1:0] rsv_rresp;
  logic rsv_rlast;
  logic [RUSER_W-1:0] rsv_ruser;
  logic rsv_map_rd_valid;
  logic [ADDR_W-1:0] rsv_map_rd_addr;
  logic rsv_map_rd_epoch;
  logic rsv_map_wr_valid;
  logic [ADDR_W-1:0] rsv_map_wr_addr;
  logic rsv_map_wr_epoch;
  event_t rsv_evt;
  logic rsv_rd_take;
  logic rsv_rd_parity;
  logic rsv_wr_take;
  logic rsv_wr_parity;

  // shared decoders
  logic map_rd_out_valid;
  map_t map_rd_out;
  logic map_wr_out_valid;
  map_t map_wr_out;

  // reserved read byte tracking
  rd_track_t track_head;
  logic track_full;
  logic unused_track_empty;
  logic track_first;
  logic [TRACK_COUNT_W-1:0] track_count;
  logic [5:0] rsv_rbytes;
  logic [5:0] track_mask;
  logic [6:0] wstrb_count;
  logic unused_track_full;

  // a class change stops intake, drains the old engine, then switches
  assign want_rsv   = cfg.port[PORT].reserved;
  assign old_idle   = mode_rsv ? rsv_idle : be_idle;
  assign be_accept  = accept && !mode_rsv;
  assign rsv_accept = accept && mode_rsv && !track_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_rsv <= 1'b0;
      want_rsv_prev <= 1'b0;
      live <= 1'b0;
      accept <= 1'b0;
    end else begin
      live <= init_done;
      want_rsv_prev <= want_rsv;
      accept <= init_done && want_rsv == mode_rsv;

      // a class that flips back while intake is already closed waits one cycle, so
      // that intake reopens no sooner after it than after any other change
      if (want_rsv != mode_rsv && want_rsv == want_rsv_prev && !accept && old_idle) begin
        mode_rsv <= want_rsv;
      end
    end
  end

  glg_port_be #(
      .PORT(PORT)
  ) u_be (
      .clk(clk),
      .rst_n(rst_n),
      .epoch(cfg.frame_parity),
      .accel(cfg.port[PORT].accel),
      .awvalid(awvalid && be_accept),
      .awready(be_awready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awuser(awuser),
      .wvalid(wvalid && live && !mode_rsv),
      .wready(be_wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .bvalid(be_bvalid),
      .bready(bready && !mode_rsv),
      .bid(be_bid),
      .bresp(be_bresp),
      .buser(be_buser),
      .arvalid(arvalid && be_accept),
      .arready(be_arready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arcache(arcache),
      .rvalid(be_rvalid),
      .rready(rready && !mode_rsv),
      .rid(be_rid),
      .rdata(be_rdata),
      .rresp(be_rresp),
      .rlast(be_rlast),
      .ruser(be_ruser),
      .rbytes(be_rbytes),
      .map_rd_valid(be_map_rd_valid),
      .map_rd_addr(be_map_rd_addr),
      .map_rd_epoch(be_map_rd_epoch),
      .map_rd_out(map_rd_out),
      .map_wr_valid(be_map_wr_valid),
      .map_wr_addr(be_map_wr_addr),
      .map_wr_epoch(be_map_wr_epoch),
      .map_wr_out(map_wr_out),
      .rd_req_valid(rd_req.valid),
      .rd_req_ready(rd_req.ready),
      .rd_req(rd_req.req),
      .wr_req_valid(wr_req.valid),
      .wr_req_ready(wr_req.ready),
      .wr_req(wr_req.req),
      .rrsp_valid(rrsp.valid),
      .rrsp(rrsp.rsp),
      .wrsp_valid(wrsp.valid),
      .wrsp(wrsp.rsp),
      .done(be_done),
      .done_parity(be_done_parity),
      .evt(be_evt),
      .idle(be_idle)
  );

  // responses always have room, because every sector owns its slot
  assign rrsp.ready = 1'b1;
  assign wrsp.ready = 1'b1;

  glg_port_rsv #(
      .PORT(PORT)
  ) u_rsv (
      .clk(clk),
      .rst_n(rst_n),
      .enable(rsv_accept),
      .awvalid(awvalid && rsv_accept),
      .awready(rsv_awready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awuser(awuser),
      .wvalid(wvalid && live && mode_rsv),
      .wready(rsv_wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .bvalid(rsv_bvalid),
      .bready(bready && mode_rsv),
      .bid(rsv_bid),
      .bresp(rsv_bresp),
      .arvalid(arvalid && rsv_accept),
      .arready(rsv_arready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .rvalid(rsv_rvalid),
      .rready(rready && mode_rsv),
      .rid(rsv_rid),
      .rdata(rsv_rdata),
      .rresp(rsv_rresp),
      .rlast(rsv_rlast),
      .ruser(rsv_ruser),
      .map_rd_valid(rsv_map_rd_valid),
      .map_rd_addr(rsv_map_rd_addr),
      .map_rd_epoch(rsv_map_rd_epoch),
      .map_rd_out_valid(map_rd_out_valid),
      .map_rd_out(map_rd_out),
      .map_wr_valid(rsv_map_wr_valid),
      .map_wr_addr(rsv_map_wr_addr),
      .map_wr_epoch(rsv_map_wr_epoch),
      .map_wr_out_valid(map_wr_out_valid),
      .map_wr_out(map_wr_out),
      .cfg(cfg),
      .grant(grant),
      .owns_any(owns_any),
      .rsv_rd(rsv_rd),
      .rsv_wr(rsv_wr),
      .rsv_rsp(rsv_rsp),
      .handover_ways(handover_ways),
      .rd_sector_take(rsv_rd_take),
      .rd_sector_parity(rsv_rd_parity),
      .wr_sector_take(rsv_wr_take),
      .wr_sector_parity(rsv_wr_parity),
      .evt(rsv_evt),
      .idle(rsv_idle)
  );

  // sectors bound to each frame parity, held back from a hand-over until done
  glg_port_inflight u_inflight (
      .clk(clk),
      .rst_n(rst_n),
      .parity(cfg.frame_parity),
      .ar_bind(arvalid && arready),
      .ar_len(arlen),
      .aw_bind(awvalid && awready),
      .aw_len(awlen),
      .be_done(be_done),
      .be_done_parity(be_done_parity),
      .rsv_rd_take(rsv_rd_take),
      .rsv_rd_parity(rsv_rd_parity),
      .rsv_wr_take(rsv_wr_take),
      .rsv_wr_parity(rsv_wr_parity),
      .busy(inflight)
  );

  // decoders, driven by the engine of the current class
  glg_cube_map u_map_rd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .in_valid(mode_rsv ? rsv_map_rd_valid : be_map_rd_valid),
      .in_addr(mode_rsv ? rsv_map_rd_addr : be_map_rd_addr),
      .in_epoch(mode_rsv ? rsv_map_rd_epoch : be_map_rd_epoch),
      .out_valid(map_rd_out_valid),
      .out(map_rd_out)
  );

  glg_cube_map u_map_wr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .in_valid(mode_rsv ? rsv_map_wr_valid : be_map_wr_valid),
      .in_addr(mode_rsv ? rsv_map_wr_addr : be_map_wr_addr),
      .in_epoch(mode_rsv ? rsv_map_wr_epoch : be_map_wr_epoch),
      .out_valid(map_wr_out_valid),
      .out(map_wr_out)
  );

  // axi channels
  assign awready = be_accept ? be_awready : rsv_accept && rsv_awready;
  // the reserved engine gates its own ARREADY with rsv_accept
  assign arready = (be_accept && be_arready) || rsv_arready;
  assign wready = live && (mode_rsv ? rsv_wready : be_wready);
  assign bvalid = mode_rsv ? rsv_bvalid : be_bvalid;
  assign bid = mode_rsv ? rsv_bid : be_bid;
  assign bresp = mode_rsv ? rsv_bresp : be_bresp;
  assign buser = mode_rsv ? '0 : be_buser;
  assign rvalid = mode_rsv ? rsv_rvalid : be_rvalid;
  assign rid = mode_rsv ? rsv_rid : be_rid;
  assign rdata = mode_rsv ? rsv_rdata : be_rdata;
  assign rresp = mode_rsv ? rsv_rresp : be_rresp;
  assign rlast = mode_rsv ? rsv_rlast : be_rlast;
  assign ruser = mode_rsv ? rsv_ruser : be_ruser;

  // reserved reads return in address order, so a queue of bursts gives their beat sizes
  glg_fifo #(
      .WIDTH($bits(rd_track_t)),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .push(arvalid && rsv_accept && rsv_arready),
      .push_data({
        (arsize > MAX_SIZE) ? MAX_SIZE : arsize, araddr[SECTOR_LOG2-1:0], arburst == 2'b00
      }),
      .full(unused_track_full),
      .pop(mode_rsv && rvalid && rready && rlast),
      .pop_data(track_head),
      .empty(unused_track_empty),
      .count(track_count)
  );

  assign track_full = track_count >= TRACK_COUNT_W'(TRACK_DEPTH - 1);
  assign track_mask = 6'((7'd1 << track_head.size) - 7'd1);
  assign rsv_rbytes = 6'((7'd1 << track_head.size) -
      {1'b0, (track_first || track_head.fixed) ? 6'(track_head.offset) & track_mask : 6'd0});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_first <= 1'b1;
    end else if (mode_rsv && rvalid && rready) begin
      track_first <= rlast;
    end
  end

  always_comb begin
    wstrb_count = '0;
    for (int i = 0; i < STRB_W; i++) begin
      wstrb_count += 7'(wstrb[i]);
    end
  end

  // status, from events that both engines register, neither being idle while one is pending
  assign evt = mode_rsv ? rsv_evt : be_evt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_bytes <= '0;
      wr_bytes <= '0;
    end else begin
      rd_bytes <= '0;
      if (rvalid && rready) begin
        rd_bytes <= mode_rsv ? rsv_rbytes : be_rbytes;
      end
      wr_bytes <= (wvalid && wready) ? 6'(wstrb_count) : '0;
    end
  end

endmodule
