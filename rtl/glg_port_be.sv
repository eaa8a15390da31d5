module glg_port_be
  import glg_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic epoch,
    input logic accel,

    // write address
    input logic awvalid,
    output logic awready,
    input logic [ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic [AXI_SIZE_W-1:0] awsize,
    input logic [AXI_BURST_W-1:0] awburst,
    input logic [AXI_CACHE_W-1:0] awcache,
    input logic [AWUSER_W-1:0] awuser,

    // write data
    input logic wvalid,
    output logic wready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,

    // write response
    output logic bvalid,
    input logic bready,
    output logic [ID_W-1:0] bid,
    output logic [AXI_RESP_W-1:0] bresp,
    output logic [BUSER_W-1:0] buser,

    // read address
    input logic arvalid,
    output logic arready,
    input logic [ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [AXI_LEN_W-1:0] arlen,
    input logic [AXI_SIZE_W-1:0] arsize,
    input logic [AXI_BURST_W-1:0] arburst,
    input logic [AXI_CACHE_W-1:0] arcache,

    // read data
    output logic rvalid,
    input logic rready,
    output logic [ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [AXI_RESP_W-1:0] rresp,
    output logic rlast,
    output logic [RUSER_W-1:0] ruser,
    output logic [BEAT_BYTES_W-1:0] rbytes,

    // address decode
    output logic map_rd_valid,
    output logic [ADDR_W-1:0] map_rd_addr,
    output logic map_rd_epoch,
    input map_t map_rd_out,
    output logic map_wr_valid,
    output logic [ADDR_W-1:0] map_wr_addr,
    output logic map_wr_epoch,
    input map_t map_wr_out,

    // sectors
    output logic  rd_req_valid,
    input  logic  rd_req_ready,
    output sreq_t rd_req,
    output logic  wr_req_valid,
    input  logic  wr_req_ready,
    output sreq_t wr_req,
    input  logic  rrsp_valid,
    input  rrsp_t rrsp,
    input  logic  wrsp_valid,
    input  wrsp_t wrsp,

    // sectors done, with the frame parity of their burst
    output logic [BE_DONE_N-1:0] done,
    output logic [BE_DONE_N-1:0] done_parity,

    output event_t evt,
    output logic   idle
);

  localparam int OWED_W = 12;
  // a beat is held from its W handshake until its sector leaves, six cycles for a single-beat
  // write whose AW comes with it, so seven beats keep one a cycle moving
  localparam int W_DEPTH = 7;

  localparam int W_PTR_W = $clog2(W_DEPTH);
  localparam int W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam logic [W_PTR_W-1:0] W_LAST = W_PTR_W'(W_DEPTH - 1);

  // An encoded half is held from its beat entering the encoder until its sector leaves, six
  // cycles for the first half of a pair at three encoder stages, so eight halves leave room
  // to keep one a cycle moving.
  localparam int PACK_DEPTH = 8;
  localparam int PACK_PTR_W = $clog2(PACK_DEPTH);
  localparam int PACK_COUNT_W = $clog2(PACK_DEPTH + 1);

  if (PACK_DEPTH != (1 << PACK_PTR_W)) begin : g_pack_depth_check
    $error("the encoded half buffer wraps by its pointer width");
  end

  // sector fields that vary, the rest being fixed per stream
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic dram;
    logic alloc;
    logic accel;
    logic [PART_W-1:0] part;
    logic [SLICE_W-1:0] slice;
    logic [QUAD_W-1:0] quad;
    logic [ROW_W-1:0] row;
    logic [DSEC_W-1:0] dsec;
  } rd_sector_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    req_kind_e kind;
    amo_op_e amo;
    logic amo_dword;
    logic dram;
    logic alloc;
    logic accel;
    logic [PART_W-1:0] part;
    logic [SLICE_W-1:0] slice;
    logic [QUAD_W-1:0] quad;
    logic [ROW_W-1:0] row;
    logic [DSEC_W-1:0] dsec;
    logic [STRB_W-1:0] strb;
    logic comp;
    logic pair;
    logic half;
  } wr_sector_t;

  logic w_q_valid;
  logic w_q_ready;
  logic w_open;

  // write data buffer
  logic [DATA_W-1:0] w_data[W_DEPTH];
  logic [STRB_W-1:0] w_strb[W_DEPTH];
  logic w_full_sector[W_DEPTH];
  logic [W_PTR_W-1:0] w_tail;
  logic [W_PTR_W-1:0] w_issue;
  logic [W_PTR_W-1:0] w_send;
  logic [W_COUNT_W-1:0] w_held;
  logic [W_COUNT_W-1:0] w_waiting;
  logic w_push;
  logic w_local;
  logic w_release;
  logic w_local_ok;
  logic w_hold;
  logic [OWED_W-1:0] owed;
  logic [OWED_W-1:0] owed_next;

  logic rd_cand_valid;
  sreq_t rd_cand;
  rd_sector_t rd_in;
  rd_sector_t rd_out;
  logic rd_room;
  logic wr_cand_valid;
  sreq_t wr_cand;
  logic wr_cand_comp;
  logic wr_cand_pair;
  logic wr_cand_half;
  wr_sector_t wr_in;
  wr_sector_t wr_out;
  logic wr_room;
  sreq_t unused_rd_cand;
  sreq_t unused_wr_cand;
  logic rd_evt_decerr;
  logic [ADDR_W-1:0] rd_evt_addr;
  logic [PORT_ERR_COUNT_W-1:0] rd_evt_slverr;
  logic [ADDR_W-1:0] rd_evt_slverr_addr;
  logic wr_evt_ack;
  logic wr_evt_decerr;
  logic wr_evt_slverr;
  logic [ADDR_W-1:0] wr_evt_addr;
  logic rd_idle;
  logic wr_idle;

  // encoded halves of compressed beats
  logic pack_push;
  logic pack_elem8;
  logic pack_room;
  logic enc_valid;
  logic unused_enc_elem8;
  logic [HALF_W-1:0] enc_half;
  logic [HALF_W-1:0] pack_half[PACK_DEPTH];
  logic [PACK_PTR_W-1:0] pack_tail;
  logic [PACK_PTR_W-1:0] pack_head;
  logic [PACK_COUNT_W-1:0] pack_count;
  logic [PACK_COUNT_W-1:0] pack_sent;
  logic [HALF_W-1:0] pack_first;
  logic [HALF_W-1:0] pack_second;
  logic [DATA_W-1:0] pack_data;

  // write data is taken only for bursts whose address was accepted
  assign owed_next = owed + ((awvalid && awready) ? OWED_W'(awlen) + 1'b1 : '0)
      - OWED_W'(wvalid && wready);
  assign wready = w_held != W_COUNT_W'(W_DEPTH) && w_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed   <= '0;
      w_open <= 1'b0;
    end else begin
      owed   <= owed_next;
      w_open <= owed_next != '0;
    end
  end

  // A beat stays in the buffer until its sector leaves, so the sector stream carries no
  // copy of the data. Beats leave in order because a beat answered locally or sent to the
  // encoder waits until every issued beat has left.
  assign w_push = wvalid && wready;
  assign w_local = w_q_ready && !w_hold;
  assign w_release = (wr_req_valid && wr_req_ready && !wr_out.comp) || w_local;
  assign w_q_valid = w_waiting != '0;
  assign w_local_ok = w_held == w_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_tail <= '0;
      w_issue <= '0;
      w_send <= '0;
      w_held <= '0;
      w_waiting <= '0;
    end else begin
      if (w_push) begin
        w_tail <= (w_tail == W_LAST) ? '0 : w_tail + 1'b1;
      end
      if (w_q_ready) begin
        w_issue <= (w_issue == W_LAST) ? '0 : w_issue + 1'b1;
      end
      if (w_release) begin
        w_send <= (w_send == W_LAST) ? '0 : w_send + 1'b1;
      end
      w_held <= w_held + W_COUNT_W'(w_push) - W_COUNT_W'(w_release);
      w_waiting <= w_waiting + W_COUNT_W'(w_push) - W_COUNT_W'(w_q_ready);
    end
  end

  // The compressed-cube test for a full sector is made here, as the beat is stored, so that
  // WSTRB does not reach the write engine's W ready.
  always_ff @(posedge clk) begin
    if (w_push) begin
      w_data[w_tail] <= wdata;
      w_strb[w_tail] <= wstrb;
      w_full_sector[w_tail] <= &wstrb;
    end
  end

  glg_port_rd #(
      .PORT(PORT)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .ar_valid(arvalid),
      .ar_ready(arready),
      .ar_id(arid),
      .ar_addr(araddr),
      .ar_len(arlen),
      .ar_size(arsize),
      .ar_burst(arburst),
      .ar_cache(arcache),
      .ar_epoch(epoch),
      .map_valid(map_rd_valid),
      .map_addr(map_rd_addr),
      .map_epoch(map_rd_epoch),
      .map_out(map_rd_out),
      .accel(accel),
      .cand_valid(rd_cand_valid),
      .cand(rd_cand),
      .cand_take(rd_room),
      .rsp_valid(rrsp_valid),
      .rsp(rrsp),
      .rvalid(rvalid),
      .rready(rready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .ruser(ruser),
      .rbytes(rbytes),
      .evt_block(wr_evt_ack),
      .evt_decerr(rd_evt_decerr),
      .evt_addr(rd_evt_addr),
      .evt_slverr(rd_evt_slverr),
      .evt_slverr_addr(rd_evt_slverr_addr),
      .done_local(done[BE_DONE_RD_LOCAL]),
      .done_local_parity(done_parity[BE_DONE_RD_LOCAL]),
      .done_rsp(done[BE_DONE_RD_RSP]),
      .done_rsp_parity(done_parity[BE_DONE_RD_RSP]),
      .done_pair(done[BE_DONE_RD_PAIR]),
      .done_pair_parity(done_parity[BE_DONE_RD_PAIR]),
      .idle(rd_idle)
  );

  glg_port_wr #(
      .PORT(PORT)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .aw_valid(awvalid),
      .aw_ready(awready),
      .aw_id(awid),
      .aw_addr(awaddr),
      .aw_len(awlen),
      .aw_size(awsize),
      .aw_burst(awburst),
      .aw_cache(awcache),
      .aw_user(awuser),
      .aw_epoch(epoch),
      .w_valid(w_q_valid),
      .w_ready(w_q_ready),
      .w_strb(w_strb[w_issue]),
      .w_full_sector(w_full_sector[w_issue]),
      .w_local_ok(w_local_ok),
      .w_hold(w_hold),
      .pack_push(pack_push),
      .pack_elem8(pack_elem8),
      .pack_room(pack_room),
      .map_valid(map_wr_valid),
      .map_addr(map_wr_addr),
      .map_epoch(map_wr_epoch),
      .map_out(map_wr_out),
      .accel(accel),
      .cand_valid(wr_cand_valid),
      .cand(wr_cand),
      .cand_comp(wr_cand_comp),
      .cand_pair(wr_cand_pair),
      .cand_half(wr_cand_half),
      .cand_take(wr_room),
      .rsp_valid(wrsp_valid),
      .rsp(wrsp),
      .bvalid(bvalid),
      .bready(bready),
      .bid(bid),
      .bresp(bresp),
      .buser(buser),
      .evt_block(rd_evt_decerr),
      .evt_ack(wr_evt_ack),
      .evt_decerr(wr_evt_decerr),
      .evt_slverr(wr_evt_slverr),
      .evt_addr(wr_evt_addr),
      .done_local(done[BE_DONE_WR_LOCAL]),
      .done_local_parity(done_parity[BE_DONE_WR_LOCAL]),
      .done_rsp(done[BE_DONE_WR_RSP]),
      .done_rsp_parity(done_parity[BE_DONE_WR_RSP]),
      .done_pair(done[BE_DONE_WR_PAIR]),
      .done_pair_parity(done_parity[BE_DONE_WR_PAIR]),
      .idle(wr_idle)
  );

  // Every compressed beat is encoded as it leaves the buffer, and its half waits here until
  // its sector leaves the skid, which reads a pair's two halves at once.
  glg_bfp_enc u_enc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pack_push),
      .in_elem8(pack_elem8),
      .in_block(w_data[w_issue]),
      .out_valid(enc_valid),
      .out_elem8(unused_enc_elem8),
      .out_half(enc_half)
  );

  assign pack_sent = (wr_req_valid && wr_req_ready && wr_out.comp) ?
      (wr_out.pair ? PACK_COUNT_W'(2) : PACK_COUNT_W'(1)) : '0;
  assign pack_room = pack_count != PACK_COUNT_W'(PACK_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pack_tail  <= '0;
      pack_head  <= '0;
      pack_count <= '0;
    end else begin
      pack_tail  <= pack_tail + PACK_PTR_W'(enc_valid);
      pack_head  <= pack_head + PACK_PTR_W'(pack_sent);
      pack_count <= pack_count + PACK_COUNT_W'(pack_push) - pack_sent;
    end
  end

  always_ff @(posedge clk) begin
    if (enc_valid) begin
      pack_half[pack_tail] <= enc_half;
    end
  end

  // sector data: a pair's halves in their own places, or one half and zeros
  assign pack_first  = pack_half[pack_head];
  assign pack_second = wr_out.pair ? pack_half[pack_head+1'b1] : '0;
  assign pack_data   = wr_out.half ? {pack_first, pack_second} : {pack_second, pack_first};

  // one sector stream per direction
  always_comb begin
    rd_in.tag = rd_cand.tag;
    rd_in.dram = rd_cand.dram;
    rd_in.alloc = rd_cand.alloc;
    rd_in.accel = rd_cand.accel;
    rd_in.part = rd_cand.part;
    rd_in.slice = rd_cand.slice;
    rd_in.quad = rd_cand.quad;
    rd_in.row = rd_cand.row;
    rd_in.dsec = rd_cand.dsec;
    wr_in.tag = wr_cand.tag;
    wr_in.kind = wr_cand.kind;
    wr_in.amo = wr_cand.amo;
    wr_in.amo_dword = wr_cand.amo_dword;
    wr_in.dram = wr_cand.dram;
    wr_in.alloc = wr_cand.alloc;
    wr_in.accel = wr_cand.accel;
    wr_in.part = wr_cand.part;
    wr_in.slice = wr_cand.slice;
    wr_in.quad = wr_cand.quad;
    wr_in.row = wr_cand.row;
    wr_in.dsec = wr_cand.dsec;
    wr_in.strb = wr_cand.strb;
    wr_in.comp = wr_cand_comp;
    wr_in.pair = wr_cand_pair;
    wr_in.half = wr_cand_half;
  end

  assign unused_rd_cand = rd_cand;
  assign unused_wr_cand = wr_cand;

  /* verilator lint_off PINCONNECTEMPTY */
  glg_port_skid #(
      .WIDTH($bits(rd_sector_t))
  ) u_rd_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_cand_valid),
      .in_ready(rd_room),
      .in_data(rd_in),
      .out_valid(rd_req_valid),
      .out_ready(rd_req_ready),
      .out_data(rd_out),
      .held_valid(),
      .held_data()
  );

  glg_port_skid #(
      .WIDTH($bits(wr_sector_t))
  ) u_wr_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wr_cand_valid),
      .in_ready(wr_room),
      .in_data(wr_in),
      .out_valid(wr_req_valid),
      .out_ready(wr_req_ready),
      .out_data(wr_out),
      .held_valid(),
      .held_data()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    rd_req = '0;
    rd_req.port = PORT_W'(PORT);
    rd_req.tag = rd_out.tag;
    rd_req.kind = REQ_READ;
    rd_req.amo = AMO_NONE;
    rd_req.dram = rd_out.dram;
    rd_req.alloc = rd_out.alloc;
    rd_req.accel = rd_out.accel;
    rd_req.part = rd_out.part;
    rd_req.slice = rd_out.slice;
    rd_req.quad = rd_out.quad;
    rd_req.row = rd_out.row;
    rd_req.dsec = rd_out.dsec;
    wr_req = '0;
    wr_req.port = PORT_W'(PORT);
    wr_req.tag = wr_out.tag;
    wr_req.kind = wr_out.kind;
    wr_req.amo = wr_out.amo;
    wr_req.amo_dword = wr_out.amo_dword;
    wr_req.dram = wr_out.dram;
    wr_req.alloc = wr_out.alloc;
    wr_req.accel = wr_out.accel;
    wr_req.part = wr_out.part;
    wr_req.slice = wr_out.slice;
    wr_req.quad = wr_out.quad;
    wr_req.row = wr_out.row;
    wr_req.dsec = wr_out.dsec;
    wr_req.strb = wr_out.strb;
    wr_req.data = wr_out.comp ? pack_data : w_data[w_send];
  end

  // Error beats of one cycle are counted together, and the address is that of the read
  // decode error, else the first read beat answered SLVERR, else the write's.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt <= '0;
      evt.decerr <= PORT_ERR_COUNT_W'(rd_evt_decerr || wr_evt_decerr);
      evt.slverr <= rd_evt_slverr + PORT_ERR_COUNT_W'(wr_evt_slverr);
      if (rd_evt_decerr) begin
        evt.addr <= rd_evt_addr;
      end else if (rd_evt_slverr != '0) begin
        evt.addr <= rd_evt_slverr_addr;
      end else if (wr_evt_decerr || wr_evt_slverr) begin
        evt.addr <= wr_evt_addr;
      end
    end
  end

  // an error event still on its way holds the engine busy, so a class change cannot drop it
  assign idle = !w_q_valid && owed == '0 && rd_idle && wr_idle && !rd_req_valid && !wr_req_valid &&
      pack_count == '0 && !wr_evt_ack && evt.decerr == '0 && evt.slverr == '0;

endmodule
