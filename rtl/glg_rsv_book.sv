module glg_rsv_book
  import glg_pkg::*;
  import glg_rsv_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input part_cfg_t [NUM_PARTS-1:0] part_cfg,
    input logic [NUM_PARTS-1:0][WAYS-1:0] handover_ways,
    input grant_t [NUM_PARTS-1:0] grant,
    input logic [NUM_PARTS-1:0] owns_any,

    // read sector at the head of its queue
    input logic rd_valid,
    input rsv_sector_t rd_head,
    input logic rd_room,
    input logic rd_offer,
    input logic ar_valid,
    input logic [SLOT_W-1:0] rd_slot,
    output logic rd_can,
    output logic rd_take,
    output logic [1:0] rd_resp,
    output logic rd_conflict,
    output logic rd_nogrant,

    // write beat at the head of its queue
    input logic wr_valid,
    input rsv_sector_t wr_head,
    input logic wr_room,
    input logic wr_offer,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,
    output logic wr_can,
    output logic wr_take,
    output logic [1:0] wr_resp,
    output logic wr_conflict,
    output logic wr_nogrant,

    // release, two cycles ahead of the bank cycle
    output logic rel_rd_valid,
    output logic [PART_W-1:0] rel_rd_part,
    output logic [QUAD_W-1:0] rel_rd_quad,
    output logic [ROW_W-1:0] rel_rd_row,
    output logic [SLOT_W-1:0] rel_rd_slot,
    output logic rel_wr_valid,
    output logic [PART_W-1:0] rel_wr_part,
    output logic [QUAD_W-1:0] rel_wr_quad,
    output rsv_wpay_t rel_wr_pay,

    output logic busy
);

  // offsets of the booking window and of the grants held, from the current cycle
  localparam int WMIN = RSV_BOOK_MIN;
  localparam int WN = RSV_WINDOW;
  localparam int GN = GRANT_AHEAD - RSV_BOOK_MIN;
  localparam int SEL_W = $clog2(WN);
  localparam int LIMIT_W = PERIOD_W + QUAD_W;
  localparam int PIDX_W = NUM_PARTS > 1 ? $clog2(NUM_PARTS) : 1;

  typedef struct packed {
    logic [PART_W-1:0] part;
    logic [QUAD_W-1:0] quad;
    logic [ROW_W-1:0]  row;
    logic [SLOT_W-1:0] slot;
  } rd_pay_t;

  typedef struct packed {
    logic [PART_W-1:0] part;
    logic [QUAD_W-1:0] quad;
  } wr_pay_t;

  typedef struct packed {
    logic valid;
    rd_pay_t pay;
  } rd_book_t;

  typedef struct packed {
    logic valid;
    wr_pay_t pay;
  } wr_book_t;

  if (GN < WN) begin : g_window_check
    $error("grants arrive too late for the booking window");
  end

  logic [NUM_PARTS-1:0][QUADS-1:0][GN-1:0] mine;
  rd_book_t rd_book[WN-1];
  wr_book_t wr_book[WN-1];
  rd_book_t rd_view[WN];
  wr_book_t wr_view[WN];
  logic [WPAY_W-1:0] cycle;
  logic [WPAY_W-1:0] release_index;
  logic [WPAY_W-1:0] book_index;
  logic book_next;
  logic pay_rd_en;
  rsv_wpay_t pay_rd_word;
  logic pay_fwd;
  rsv_wpay_t pay_fwd_word;
  logic [NUM_PARTS-1:0][LIMIT_W-1:0] limit;
  logic [LIMIT_W-1:0] rd_wait;
  logic [LIMIT_W-1:0] wr_wait;

  logic [WN-1:0] rd_cand_alone;
  logic [WN-1:0] rd_cand_after;
  logic [WN-1:0] wr_cand_alone;
  logic [WN-1:0] wr_cand_after;
  logic [SEL_W-1:0] rd_sel;
  logic [SEL_W-1:0] rd_sel_alone;
  logic [SEL_W-1:0] rd_sel_after;
  logic [SEL_W-1:0] wr_sel;
  logic [SEL_W-1:0] wr_sel_alone;
  logic [SEL_W-1:0] wr_sel_after;
  logic rd_found;
  logic rd_found_alone;
  logic rd_found_after;
  logic wr_found;
  logic wr_found_alone;
  logic wr_found_after;
  logic rd_first;
  logic same_quad;
  logic w_wait;
  logic ar_live;
  logic w_first;
  logic rd_could;
  logic wr_could;
  logic rd_yield;
  logic wr_yield;
  logic rd_after;
  logic wr_after;
  logic rd_can_alone;
  logic rd_can_after;
  logic wr_can_alone;
  logic wr_can_after;
  logic rd_granted;
  logic wr_granted;
  logic rd_needs;
  logic wr_needs;
  logic rd_timeout;
  logic wr_timeout;
  logic rd_book_now;
  logic wr_book_now;
  rd_pay_t rd_new;
  wr_pay_t wr_new;
  rsv_wpay_t wr_new_pay;
  logic [GRANULES-1:0] gmask;
  logic [GRANULES-1:0] gpartial;
  logic [PIDX_W-1:0] rd_pidx;
  logic [PIDX_W-1:0] wr_pidx;
  logic rd_handover;
  logic wr_handover;

  // the decode never names a partition beyond the build
  assign rd_pidx = rd_head.part[PIDX_W-1:0];
  assign wr_pidx = wr_head.part[PIDX_W-1:0];

  // own grants, one bank cycle entering per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mine <= '0;
    end else begin
      for (int k = 0; k < NUM_PARTS; k++) begin
        for (int q = 0; q < QUADS; q++) begin
          mine[k][q] <= {
            grant[k].valid[q] && grant[k].owner[q] == PORT_W'($unsigned(PORT)), mine[k][q][GN-1:1]
          };
        end
      end
    end
  end

  // no-grant limit per partition: four table periods, because one period of a table
  // shorter than four cycles shows a port only some of the quadrants
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit <= '0;
    end else begin
      for (int k = 0; k < NUM_PARTS; k++) begin
        limit[k] <= {
          (PERIOD_W'(part_cfg[k].slot_len_m1) + 1'b1) * (PERIOD_W'(part_cfg[k].slot_dur_m1) + 1'b1),
          QUAD_W'(0)
        };
      end
    end
  end

  // bookings seen over the whole window, the newest offset always free
  always_comb begin
    for (int i = 0; i < WN - 1; i++) begin
      rd_view[i] = rd_book[i];
      wr_view[i] = wr_book[i];
    end
    rd_view[WN-1] = '0;
    wr_view[WN-1] = '0;
  end

  // rows of ways the cache still holds are refused, whatever the grants
  assign rd_handover = handover_ways[rd_pidx][rd_head.row[ROW_W-1-:WAY_W]];
  assign wr_handover = handover_ways[wr_pidx][wr_head.row[ROW_W-1-:WAY_W]];

  // Priority between the read and the write of one cycle comes from registered state: a later
  // sector of a read burst chooses before the W beat, and sector 0 chooses after the W beat when
  // that beat was already waiting in the previous cycle or ARVALID was low then. Each side is
  // found alone and after the other.
  assign rd_first = rd_head.beat.first;
  assign rd_needs = !rd_head.decerr && !rd_head.dram && !rd_handover && owns_any[rd_pidx];
  assign wr_needs = !wr_head.decerr && !wr_head.dram && !wr_head.beat.atomic && !wr_handover &&
      owns_any[wr_pidx];

  // candidates alone
  always_comb begin
    for (int i = 0; i < WN; i++) begin
      rd_cand_alone[i] = mine[rd_pidx][rd_head.quad][i] && !rd_view[i].valid &&
          !(wr_view[i].valid && wr_view[i].pay.part == rd_head.part &&
            wr_view[i].pay.quad == rd_head.quad);
      wr_cand_alone[i] = mine[wr_pidx][wr_head.quad][i] && !wr_view[i].valid &&
          !(rd_view[i].valid && rd_view[i].pay.part == wr_head.part &&
            rd_view[i].pay.quad == wr_head.quad);
    end
    rd_found_alone = |rd_cand_alone;
    wr_found_alone = |wr_cand_alone;
    rd_sel_alone   = '0;
    wr_sel_alone   = '0;
    for (int i = WN - 1; i >= 0; i--) begin
      if (rd_cand_alone[i]) begin
        rd_sel_alone = SEL_W'($unsigned(i));
      end
      if (wr_cand_alone[i]) begin
        wr_sel_alone = SEL_W'($unsigned(i));
      end
    end
  end

  // candidates after the other side's booking of this cycle
  assign same_quad = rd_head.part == wr_head.part && rd_head.quad == wr_head.quad;

  always_comb begin
    for (int i = 0; i < WN; i++) begin
      rd_cand_after[i] = rd_cand_alone[i] && !(same_quad && wr_sel_alone == SEL_W'($unsigned(i)));
      wr_cand_after[i] = wr_cand_alone[i] && !(same_quad && rd_sel_alone == SEL_W'($unsigned(i)));
    end
    rd_found_after = |rd_cand_after;
    wr_found_after = |wr_cand_after;
    rd_sel_after   = '0;
    wr_sel_after   = '0;
    for (int i = WN - 1; i >= 0; i--) begin
      if (rd_cand_after[i]) begin
        rd_sel_after = SEL_W'($unsigned(i));
      end
      if (wr_cand_after[i]) begin
        wr_sel_after = SEL_W'($unsigned(i));
      end
    end
  end

  // W beat waiting, and ARVALID, in the previous cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_wait  <= 1'b0;
      ar_live <= 1'b0;
    end else begin
      w_wait  <= wr_offer && !wr_take;
      ar_live <= ar_valid;
    end
  end

  assign w_first = rd_first && (w_wait || !ar_live);
  assign rd_could = rd_valid && rd_room && rd_needs && rd_found_alone;
  assign wr_could = wr_valid && wr_room && wr_needs && wr_found_alone;

  // ARREADY and WREADY leave room for the side that chooses first whether or not it is offered,
  // so that neither handshake waits on the other channel. A fresh W beat can therefore yield to
  // a read head whose AR has gone, and an AR in its first cycle after ARVALID was low to a W beat
  // that is not valid, each for one cycle, because the other side chooses second in the next.
  // The bank cycles taken follow the handshakes made.
  assign rd_yield = w_first && wr_could;
  assign wr_yield = !w_first && rd_could;
  assign rd_after = rd_yield && wr_offer;
  assign wr_after = wr_yield && rd_offer;

  // read
  assign rd_found = rd_after ? rd_found_after : rd_found_alone;
  assign rd_sel = rd_after ? rd_sel_after : rd_sel_alone;

  // grants already booked by this port still serve the sector later, so only a window
  // without any grant of the port counts towards the limit
  assign rd_granted = mine[rd_pidx][rd_head.quad][WN-1:0] != '0;
  assign rd_timeout = rd_wait >= limit[rd_pidx];
  assign rd_can_alone = rd_valid && rd_room && (!rd_needs || rd_found_alone || rd_timeout);
  assign rd_can_after = rd_valid && rd_room && (!rd_needs || rd_found_after || rd_timeout);
  assign rd_can = rd_yield ? rd_can_after : rd_can_alone;
  assign rd_take = rd_can && rd_offer;
  assign rd_book_now = rd_take && rd_needs && rd_found;
  assign rd_nogrant = rd_take && rd_needs && !rd_found;
  assign rd_conflict = rd_valid && rd_room && rd_offer && rd_needs && !rd_found &&
      !rd_timeout && !rd_first;

  always_comb begin
    if (rd_head.decerr) begin
      rd_resp = RESP_DECERR;
    end else if (!rd_needs || !rd_found) begin
      rd_resp = RESP_SLVERR;
    end else begin
      rd_resp = RESP_OKAY;
    end
  end

  // write
  assign wr_found = wr_after ? wr_found_after : wr_found_alone;
  assign wr_sel   = wr_after ? wr_sel_after : wr_sel_alone;

  always_comb begin
    for (int g = 0; g < GRANULES; g++) begin
      gmask[g] = &wstrb[4*g+:4];
      gpartial[g] = |wstrb[4*g+:4] && !gmask[g];
    end
  end

  assign wr_granted = mine[wr_pidx][wr_head.quad][WN-1:0] != '0;
  assign wr_timeout = wr_wait >= limit[wr_pidx];
  assign wr_can_alone = wr_valid && wr_room && (!wr_needs || wr_found_alone || wr_timeout);
  assign wr_can_after = wr_valid && wr_room && (!wr_needs || wr_found_after || wr_timeout);
  assign wr_can = wr_yield ? wr_can_after : wr_can_alone;
  assign wr_take = wr_can && wr_offer;
  assign wr_book_now = wr_take && wr_needs && wr_found;
  assign wr_nogrant = wr_take && wr_needs && !wr_found;
  assign wr_conflict = wr_valid && wr_room && wr_offer && wr_needs && !wr_found &&
      !wr_timeout && !wr_head.beat.first;

  always_comb begin
    if (wr_head.decerr) begin
      wr_resp = RESP_DECERR;
    end else if (!wr_needs || !wr_found || |gpartial) begin
      wr_resp = RESP_SLVERR;
    end else begin
      wr_resp = RESP_OKAY;
    end
  end

  // waiting for a grant, four table periods at most
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_wait <= '0;
      wr_wait <= '0;
    end else begin
      if (rd_take || !rd_valid) begin
        rd_wait <= '0;
      end else if (rd_valid && rd_room && rd_offer && rd_needs && !rd_granted && !rd_timeout) begin
        rd_wait <= rd_wait + 1'b1;
      end

      if (wr_take || !wr_valid) begin
        wr_wait <= '0;
      end else if (wr_valid && wr_room && wr_offer && wr_needs && !wr_granted && !wr_timeout) begin
        wr_wait <= wr_wait + 1'b1;
      end
    end
  end

  // booked maps, shifted one bank cycle per cycle
  always_comb begin
    rd_new.part = rd_head.part;
    rd_new.quad = rd_head.quad;
    rd_new.row = rd_head.row;
    rd_new.slot = rd_slot;
    wr_new.part = wr_head.part;
    wr_new.quad = wr_head.quad;
    wr_new_pay.row = wr_head.row;
    wr_new_pay.gmask = gmask;
    wr_new_pay.data = wdata;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WN - 1; i++) begin
        rd_book[i].valid <= 1'b0;
        wr_book[i].valid <= 1'b0;
      end
      rel_rd_valid <= 1'b0;
      rel_wr_valid <= 1'b0;
      cycle <= '0;
    end else begin
      for (int i = 0; i < WN - 1; i++) begin
        rd_book[i].valid <= (rd_book_now && rd_sel == SEL_W'($unsigned(
            i + 1
        ))) || rd_view[i+1].valid;
        wr_book[i].valid <= (wr_book_now && wr_sel == SEL_W'($unsigned(
            i + 1
        ))) || wr_view[i+1].valid;
      end
      rel_rd_valid <= (rd_book_now && rd_sel == '0) || rd_view[0].valid;
      rel_wr_valid <= (wr_book_now && wr_sel == '0) || wr_view[0].valid;
      cycle <= cycle + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WN - 1; i++) begin
      rd_book[i].pay <= (rd_book_now && rd_sel == SEL_W'($unsigned(
          i + 1
      ))) ? rd_new : rd_view[i+1].pay;
      wr_book[i].pay <= (wr_book_now && wr_sel == SEL_W'($unsigned(
          i + 1
      ))) ? wr_new : wr_view[i+1].pay;
    end

    if (rd_book_now && rd_sel == '0) begin
      {rel_rd_part, rel_rd_quad, rel_rd_row, rel_rd_slot} <= rd_new;
    end else begin
      {rel_rd_part, rel_rd_quad, rel_rd_row, rel_rd_slot} <= rd_view[0].pay;
    end

    if (wr_book_now && wr_sel == '0) begin
      {rel_wr_part, rel_wr_quad} <= wr_new;
      rel_wr_pay <= wr_new_pay;
    end else begin
      {rel_wr_part, rel_wr_quad} <= wr_view[0].pay;
      rel_wr_pay <= pay_fwd ? pay_fwd_word : pay_rd_word;
    end
  end

  // write payload by bank cycle, read a cycle ahead of its release
  assign release_index = cycle + WPAY_W'($unsigned(WMIN));
  assign book_index = release_index + WPAY_W'({1'b0, wr_sel});
  assign book_next = wr_book_now && wr_sel == SEL_W'(1);
  assign pay_rd_en = book_next || wr_view[1].valid;

  glg_sram_1r1w #(
      .DEPTH(WPAY_ENTRIES),
      .WIDTH($bits(rsv_wpay_t))
  ) u_wpay (
      .clk(clk),
      .wr_en(wr_book_now),
      .wr_addr(book_index),
      .wr_data(wr_new_pay),
      .rd_en(pay_rd_en),
      .rd_addr(release_index + 1'b1),
      .rd_data(pay_rd_word)
  );

  // a payload booked for the next release is written while it is read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pay_fwd <= 1'b0;
    end else begin
      pay_fwd <= book_next;
    end
  end

  always_ff @(posedge clk) begin
    if (book_next) begin
      pay_fwd_word <= wr_new_pay;
    end
  end

  always_comb begin
    busy = rel_rd_valid || rel_wr_valid;
    for (int i = 0; i < WN - 1; i++) begin
      busy = busy || rd_book[i].valid || wr_book[i].valid;
    end
  end

endmodule
