module glg_port_rsv
  import glg_pkg::*;
#(
    parameter int PORT = 0
) (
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

    // address decode, shared with the best-effort engine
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

    // grants and modes
    glg_cfg_if.unit cfg,
    input grant_t [NUM_PARTS-1:0] grant,
    input logic [NUM_PARTS-1:0] owns_any,

    // reserved sectors
    glg_rsv_port_if.src rsv_rd,
    glg_rsv_port_if.src rsv_wr,
    glg_rsv_rsp_if.dst  rsv_rsp,

    // scratchpad ways still held by the cache, and sectors taken
    input logic [NUM_PARTS-1:0][WAYS-1:0] handover_ways,
    output logic rd_sector_take,
    output logic rd_sector_parity,
    output logic wr_sector_take,
    output logic wr_sector_parity,

    // status
    output event_t evt,
    output logic   idle
);
  import glg_rsv_pkg::*;

  logic rd_head_valid;
  rsv_sector_t rd_head;
  logic rd_head_open;
  logic rd_busy;
  logic rd_room;
  logic rd_offer;
  logic rd_can;
  logic rd_take;
  logic [1:0] rd_resp;
  logic rd_conflict;
  logic rd_nogrant;
  logic [SLOT_W-1:0] rd_slot;
  logic rd_late;
  logic [SADDR_W-1:0] rd_late_saddr;
  logic rd_ret_busy;
  logic rd_ret_expect;
  logic rd_load_fault;
  logic rd_poison;
  logic [SADDR_W-1:0] rd_poison_saddr;
  logic rd_error;
  logic rsp_valid;

  logic wr_head_valid;
  rsv_sector_t wr_head;
  logic wr_busy;
  logic wr_room;
  logic b_room;
  logic wr_can;
  logic wr_take;
  logic [1:0] wr_resp;
  logic wr_conflict;
  logic wr_nogrant;
  logic [1:0] wr_acc;
  logic [1:0] wr_burst_resp;
  logic wr_late;
  logic [SADDR_W-1:0] wr_late_saddr;
  logic wr_ret_busy;
  logic wr_error;

  logic book_busy;
  logic rel_rd_valid;
  logic [PART_W-1:0] rel_rd_part;
  logic [QUAD_W-1:0] rel_rd_quad;
  logic [ROW_W-1:0] rel_rd_row;
  logic [SLOT_W-1:0] rel_rd_slot;
  logic rel_wr_valid;
  logic [PART_W-1:0] rel_wr_part;
  logic [QUAD_W-1:0] rel_wr_quad;
  rsv_wpay_t rel_wr_pay;

  event_t evt_next;

  // read sectors, decoded ahead of the address handshake
  glg_rsv_rd_front u_rd_front (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .frame_parity(cfg.frame_parity),
      .ret_busy(rd_ret_busy),
      .arvalid(arvalid),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .map_valid(map_rd_valid),
      .map_addr(map_rd_addr),
      .map_epoch(map_rd_epoch),
      .map_out_valid(map_rd_out_valid),
      .map_out(map_rd_out),
      .head_valid(rd_head_valid),
      .head(rd_head),
      .head_open(rd_head_open),
      .head_can(rd_can),
      .arready(arready),
      .take(rd_take),
      .busy(rd_busy)
  );

  // write beats, decoded from the address queue
  glg_rsv_wr_front u_wr_front (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .frame_parity(cfg.frame_parity),
      .awvalid(awvalid),
      .awready(awready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awuser(awuser),
      .map_valid(map_wr_valid),
      .map_addr(map_wr_addr),
      .map_epoch(map_wr_epoch),
      .map_out_valid(map_wr_out_valid),
      .map_out(map_wr_out),
      .head_valid(wr_head_valid),
      .head(wr_head),
      .take(wr_take),
      .busy(wr_busy)
  );

  // enable only gates new addresses, accepted bursts always complete
  assign rd_offer = !rd_head.beat.first || (arvalid && rd_head_open);
  assign wr_room  = !wr_head.beat.last || b_room;
  assign wready   = wr_can;

  glg_rsv_book #(
      .PORT(PORT)
  ) u_book (
      .clk(clk),
      .rst_n(rst_n),
      .part_cfg(cfg.part),
      .handover_ways(handover_ways),
      .grant(grant),
      .owns_any(owns_any),
      .rd_valid(rd_head_valid),
      .rd_head(rd_head),
      .rd_room(rd_room),
      .rd_offer(rd_offer),
      .ar_valid(arvalid),
      .rd_slot(rd_slot),
      .rd_can(rd_can),
      .rd_take(rd_take),
      .rd_resp(rd_resp),
      .rd_conflict(rd_conflict),
      .rd_nogrant(rd_nogrant),
      .wr_valid(wr_head_valid),
      .wr_head(wr_head),
      .wr_room(wr_room),
      .wr_offer(wvalid),
      .wdata(wdata),
      .wstrb(wstrb),
      .wr_can(wr_can),
      .wr_take(wr_take),
      .wr_resp(wr_resp),
      .wr_conflict(wr_conflict),
      .wr_nogrant(wr_nogrant),
      .rel_rd_valid(rel_rd_valid),
      .rel_rd_part(rel_rd_part),
      .rel_rd_quad(rel_rd_quad),
      .rel_rd_row(rel_rd_row),
      .rel_rd_slot(rel_rd_slot),
      .rel_wr_valid(rel_wr_valid),
      .rel_wr_part(rel_wr_part),
      .rel_wr_quad(rel_wr_quad),
      .rel_wr_pay(rel_wr_pay),
      .busy(book_busy)
  );

  assign rsp_valid = rsv_rsp.valid;
  // a copy of rd_take away from the booking logic's fanout
  assign rd_sector_take = rd_can && rd_offer;
  assign rd_sector_parity = rd_head.beat.epoch;
  assign wr_sector_take = wr_take;
  assign wr_sector_parity = wr_head.beat.epoch;

  // reserved sector release
  assign rsv_rd.valid = rel_rd_valid;
  assign rsv_rd.part = rel_rd_part;
  assign rsv_rd.quad = rel_rd_quad;
  assign rsv_rd.req.write = 1'b0;
  assign rsv_rd.req.port = PORT_W'($unsigned(PORT));
  assign rsv_rd.req.row = rel_rd_row;
  assign rsv_rd.req.gmask = '0;
  assign rsv_rd.req.data = '0;

  assign rsv_wr.valid = rel_wr_valid;
  assign rsv_wr.part = rel_wr_part;
  assign rsv_wr.quad = rel_wr_quad;
  assign rsv_wr.req.write = 1'b1;
  assign rsv_wr.req.port = PORT_W'($unsigned(PORT));
  assign rsv_wr.req.row = rel_wr_pay.row;
  assign rsv_wr.req.gmask = rel_wr_pay.gmask;
  assign rsv_wr.req.data = rel_wr_pay.data;

  // read return and r channel
  glg_rsv_rd_ret u_rd_ret (
      .clk(clk),
      .rst_n(rst_n),
      .take(rd_take),
      .take_bank(rd_resp == RESP_OKAY),
      .take_resp(rd_resp),
      .take_id(rd_head.beat.id),
      .take_last(rd_head.beat.last),
      .take_saddr(rd_head.beat.saddr),
      .alloc_slot(rd_slot),
      .room(rd_room),
      .rel_valid(rel_rd_valid),
      .rel_slot(rel_rd_slot),
      .rsp_valid(rsv_rsp.valid),
      .rsp_poison(rsv_rsp.rsp.poison),
      .rsp_data(rsv_rsp.rsp.data),
      .rvalid(rvalid),
      .rready(rready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .ruser(ruser),
      .late(rd_late),
      .late_saddr(rd_late_saddr),
      .poison_evt(rd_poison),
      .poison_saddr(rd_poison_saddr),
      .busy(rd_ret_busy),
      .ret_expect(rd_ret_expect),
      .load_fault(rd_load_fault)
  );

  // burst response, the worst beat wins
  always_comb begin
    wr_burst_resp = wr_head.beat.first ? wr_resp : wr_acc;
    if (wr_resp > wr_burst_resp) begin
      wr_burst_resp = wr_resp;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_acc <= RESP_OKAY;
    end else if (wr_take) begin
      wr_acc <= wr_burst_resp;
    end
  end

  glg_rsv_wr_ret u_wr_ret (
      .clk(clk),
      .rst_n(rst_n),
      .take_last(wr_take && wr_head.beat.last),
      .take_id(wr_head.beat.id),
      .take_resp(wr_burst_resp),
      .take_saddr(wr_head.beat.saddr),
      .room(b_room),
      .bvalid(bvalid),
      .bready(bready),
      .bid(bid),
      .bresp(bresp),
      .late(wr_late),
      .late_saddr(wr_late_saddr),
      .busy(wr_ret_busy)
  );

  // A booked read, a booked write beat and a poisoned bank return can be errors of one cycle.
  // They are counted together, and the address is the first of them in that order.
  assign rd_error = rd_take && rd_resp != RESP_OKAY && !rd_nogrant;
  assign wr_error = wr_take && wr_resp != RESP_OKAY && !wr_nogrant;

  always_comb begin
    evt_next = '0;
    evt_next.decerr = PORT_ERR_COUNT_W'(rd_take && rd_resp == RESP_DECERR) +
        PORT_ERR_COUNT_W'(wr_take && wr_resp == RESP_DECERR);
    evt_next.slverr = PORT_ERR_COUNT_W'(rd_take && rd_resp == RESP_SLVERR && !rd_nogrant) +
        PORT_ERR_COUNT_W'(wr_take && wr_resp == RESP_SLVERR && !wr_nogrant) +
        PORT_ERR_COUNT_W'(rd_poison);
    evt_next.rsv_conflict = rd_conflict || wr_conflict;
    evt_next.rsv_nogrant = rd_nogrant || wr_nogrant;
    evt_next.rsv_late = rd_late || wr_late;
    if (rd_error) begin
      evt_next.addr = {rd_head.beat.saddr, SECTOR_LOG2'(0)};
    end else if (wr_error) begin
      evt_next.addr = {wr_head.beat.saddr, SECTOR_LOG2'(0)};
    end else if (rd_poison) begin
      evt_next.addr = {rd_poison_saddr, SECTOR_LOG2'(0)};
    end else if (rd_conflict || (rd_take && rd_resp != RESP_OKAY)) begin
      evt_next.addr = {rd_head.beat.saddr, SECTOR_LOG2'(0)};
    end else if (wr_conflict || (wr_take && wr_resp != RESP_OKAY)) begin
      evt_next.addr = {wr_head.beat.saddr, SECTOR_LOG2'(0)};
    end else if (rd_late) begin
      evt_next.addr = {rd_late_saddr, SECTOR_LOG2'(0)};
    end else if (wr_late) begin
      evt_next.addr = {wr_late_saddr, SECTOR_LOG2'(0)};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt <= evt_next;
    end
  end

  assign idle = !rd_busy && !rd_ret_busy && !wr_busy && !wr_ret_busy && !book_busy && !rd_poison;

  /* verilator lint_off UNUSEDSIGNAL */
  // wlast follows awlen and is checked by the bound checker
  logic unused_in;
  assign unused_in = wlast ^ rd_ret_expect ^ rd_load_fault ^ rsp_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
