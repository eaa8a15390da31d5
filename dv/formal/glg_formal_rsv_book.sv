module glg_formal_rsv_book
  import glg_pkg::*;
  import glg_rsv_pkg::*;
#(
    parameter int PORT = NUM_PORTS - 1
) (
    input logic clk,
    input logic rst_n,
    input part_cfg_t [NUM_PARTS-1:0] part_cfg,
    input grant_t [NUM_PARTS-1:0] grant,
    input logic [NUM_PARTS-1:0] owns_any,
    input logic [NUM_PARTS-1:0][WAYS-1:0] handover_ways,

    input logic rd_valid,
    input rsv_sector_t rd_head,
    input logic rd_room,
    input logic rd_offer,
    input logic ar_valid,
    input logic [SLOT_W-1:0] rd_slot,

    input logic wr_valid,
    input rsv_sector_t wr_head,
    input logic wr_room,
    input logic wr_offer,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb
);

  // booking window of a sector taken in cycle t is bank cycles t + FIRST to t + LAST,
  // and each is released RSV_REQ_LEAD cycles ahead of its bank cycle
  localparam int FIRST = RSV_BOOK_MIN;
  localparam int LAST = RSV_BOOK_MAX;
  localparam int REL_FIRST = FIRST - RSV_REQ_LEAD;
  localparam int REL_LAST = LAST - RSV_REQ_LEAD;
  localparam int AGE = GRANT_LEAD - GRANT_PIPE - RSV_REQ_LEAD;
  localparam int WAIT_W = $clog2(REL_LAST + 2);
  localparam logic [SLOT_W-1:0] RD_TAG = '1;
  localparam int WTAG_W = 8;
  localparam logic [WTAG_W-1:0] WR_TAG = 8'hA5;

  logic rd_can;
  logic rd_take;
  logic [1:0] rd_resp;
  logic rd_conflict;
  logic rd_nogrant;
  logic wr_can;
  logic wr_take;
  logic [1:0] wr_resp;
  logic wr_conflict;
  logic wr_nogrant;
  logic rel_rd_valid;
  logic [PART_W-1:0] rel_rd_part;
  logic [QUAD_W-1:0] rel_rd_quad;
  logic [ROW_W-1:0] rel_rd_row;
  logic [SLOT_W-1:0] rel_rd_slot;
  logic rel_wr_valid;
  logic [PART_W-1:0] rel_wr_part;
  logic [QUAD_W-1:0] rel_wr_quad;
  rsv_wpay_t rel_wr_pay;
  logic busy;

  glg_rsv_book #(
      .PORT(PORT)
  ) u_book (
      .clk(clk),
      .rst_n(rst_n),
      .part_cfg(part_cfg),
      .grant(grant),
      .owns_any(owns_any),
      .handover_ways(handover_ways),
      .rd_valid(rd_valid),
      .rd_head(rd_head),
      .rd_room(rd_room),
      .rd_offer(rd_offer),
      .ar_valid(ar_valid),
      .rd_slot(rd_slot),
      .rd_can(rd_can),
      .rd_take(rd_take),
      .rd_resp(rd_resp),
      .rd_conflict(rd_conflict),
      .rd_nogrant(rd_nogrant),
      .wr_valid(wr_valid),
      .wr_head(wr_head),
      .wr_room(wr_room),
      .wr_offer(wr_offer),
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
      .busy(busy)
  );

  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checking <= 1'b1;
    end
  end

  // own grants of the bank cycle now being released
  logic [AGE-1:0][NUM_PARTS-1:0][QUADS-1:0] mine_history;
  logic [NUM_PARTS-1:0][QUADS-1:0] mine_now;

  always_comb begin
    for (int k = 0; k < NUM_PARTS; k++) begin
      for (int q = 0; q < QUADS; q++) begin
        mine_now[k][q] = grant[k].valid[q] && grant[k].owner[q] == PORT_W'(PORT);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mine_history <= '0;
    end else begin
      mine_history <= {mine_history[AGE-2:0], mine_now};
    end
  end

  function automatic logic granted(input logic [NUM_PARTS-1:0][QUADS-1:0] mine,
                                   input logic [PART_W-1:0] part, input logic [QUAD_W-1:0] quad);
    logic result;
    result = 1'b0;
    for (int k = 0; k < NUM_PARTS; k++) begin
      if (part == PART_W'(k)) begin
        result = mine[k][quad];
      end
    end
    return result;
  endfunction

  function automatic logic part_owned(input logic [NUM_PARTS-1:0] owns,
                                      input logic [PART_W-1:0] part);
    logic result;
    result = 1'b0;
    for (int k = 0; k < NUM_PARTS; k++) begin
      if (part == PART_W'(k)) begin
        result = owns[k];
      end
    end
    return result;
  endfunction

  // rows of ways in hand-over are refused
  function automatic logic in_handover(input logic [NUM_PARTS-1:0][WAYS-1:0] ways,
                                       input logic [PART_W-1:0] part, input logic [ROW_W-1:0] row);
    logic result;
    result = 1'b0;
    for (int k = 0; k < NUM_PARTS; k++) begin
      if (part == PART_W'(k)) begin
        result = ways[k][row[ROW_W-1-:WAY_W]];
      end
    end
    return result;
  endfunction

  // a sector is performed unless it is refused or finds no grant in time
  logic rd_allowed;
  logic wr_allowed;
  logic rd_performed;
  logic wr_performed;

  assign rd_allowed = !rd_head.decerr && !rd_head.dram && part_owned(
      owns_any, rd_head.part
  ) && !in_handover(
      handover_ways, rd_head.part, rd_head.row
  );
  assign wr_allowed = !wr_head.decerr && !wr_head.dram && !wr_head.beat.atomic && part_owned(
      owns_any, wr_head.part
  ) && !in_handover(
      handover_ways, wr_head.part, wr_head.row
  );
  assign rd_performed = rd_take && rd_allowed && !rd_nogrant;
  assign wr_performed = wr_take && wr_allowed && !wr_nogrant;

  // one tagged read and one tagged write, chosen by the solver, with the cycles since booking
  logic rd_armed;
  logic rd_released;
  logic [WAIT_W-1:0] rd_wait;
  rsv_sector_t rd_watch;
  logic wr_armed;
  logic wr_released;
  logic [WAIT_W-1:0] wr_wait;
  rsv_sector_t wr_watch;
  logic [DATA_W-1:0] wr_watch_data;
  logic rd_tagged;
  logic wr_tagged;
  logic rel_rd_tagged;
  logic rel_wr_tagged;

  assign rd_tagged = rd_performed && rd_slot == RD_TAG;
  assign wr_tagged = wr_performed && wdata[WTAG_W-1:0] == WR_TAG;
  assign rel_rd_tagged = rel_rd_valid && rel_rd_slot == RD_TAG;
  assign rel_wr_tagged = rel_wr_valid && rel_wr_pay.data[WTAG_W-1:0] == WR_TAG;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_armed <= 1'b0;
      rd_released <= 1'b0;
      rd_wait <= '0;
      wr_armed <= 1'b0;
      wr_released <= 1'b0;
      wr_wait <= '0;
    end else begin
      if (rd_tagged) begin
        rd_armed <= 1'b1;
        rd_wait  <= WAIT_W'(1);
        rd_watch <= rd_head;
      end
      if (rd_armed && !rd_released && rd_wait <= WAIT_W'(REL_LAST)) begin
        rd_wait <= rd_wait + 1'b1;
      end
      if (rel_rd_tagged) begin
        rd_released <= 1'b1;
      end
      if (wr_tagged) begin
        wr_armed <= 1'b1;
        wr_wait <= WAIT_W'(1);
        wr_watch <= wr_head;
        wr_watch_data <= wdata;
      end
      if (wr_armed && !wr_released && wr_wait <= WAIT_W'(REL_LAST)) begin
        wr_wait <= wr_wait + 1'b1;
      end
      if (rel_wr_tagged) begin
        wr_released <= 1'b1;
      end
    end
  end

  // legal inputs: partitions of the build, one booking per tag
  always_comb begin
    if (checking && rst_n) begin
      assume (32'(rd_head.part) < NUM_PARTS);
      assume (32'(wr_head.part) < NUM_PARTS);
      assume (!(rd_tagged && rd_armed));
      assume (!(wr_tagged && wr_armed));
    end
  end

  // proved
  logic rd_gap_ok;
  logic wr_gap_ok;

  assign rd_gap_ok = rd_wait >= WAIT_W'(REL_FIRST) && rd_wait <= WAIT_W'(REL_LAST);
  assign wr_gap_ok = wr_wait >= WAIT_W'(REL_FIRST) && wr_wait <= WAIT_W'(REL_LAST);

  always_comb begin
    if (checking && rst_n) begin
      // releases only on own grants, read and write apart
      assert (!rel_rd_valid || granted(mine_history[AGE-1], rel_rd_part, rel_rd_quad));
      assert (!rel_wr_valid || granted(mine_history[AGE-1], rel_wr_part, rel_wr_quad));
      assert (!(rel_rd_valid && rel_wr_valid && rel_rd_part == rel_wr_part
                && rel_rd_quad == rel_wr_quad));

      // refused sectors are never answered OKAY
      assert (!(rd_take && !rd_allowed && rd_resp == RESP_OKAY));
      assert (!(wr_take && !wr_allowed && wr_resp == RESP_OKAY));

      assert (!rd_released || rd_armed);
      assert (!wr_released || wr_armed);

      // every performed sector is released once, inside its window, as booked
      assert (!rel_rd_tagged || (rd_armed && !rd_released && rd_gap_ok
              && rel_rd_part == rd_watch.part && rel_rd_quad == rd_watch.quad
              && rel_rd_row == rd_watch.row));
      assert (!(rd_armed && !rd_released && rd_wait > WAIT_W'(REL_LAST)));
      assert (!rel_wr_tagged || (wr_armed && !wr_released && wr_gap_ok
              && rel_wr_part == wr_watch.part && rel_wr_quad == wr_watch.quad
              && rel_wr_pay.row == wr_watch.row && rel_wr_pay.data == wr_watch_data));
      assert (!(wr_armed && !wr_released && wr_wait > WAIT_W'(REL_LAST)));
    end
  end

  // induction invariants on the booking state of the unit
  localparam int HELD = GRANT_LEAD - GRANT_PIPE - RSV_BOOK_MIN;
  localparam int WN = RSV_BOOK_MAX - RSV_BOOK_MIN + 1;

  logic [WN-2:0] rd_held_tagged;
  logic [WN-2:0] wr_held_tagged;
  logic [WN-2:0][DATA_W-1:0] wr_held_data;
  logic [WN-2:0][ROW_W-1:0] wr_held_row;

  // the payload of offset 0 is the word read a cycle ahead, or the one forwarded around
  // the payload memory when it was booked in that cycle
  rsv_wpay_t [WN-2:0] wr_held;

  always_comb begin
    for (int i = 0; i < WN - 1; i++) begin
      rd_held_tagged[i] = u_book.rd_book[i].valid && u_book.rd_book[i].pay.slot == RD_TAG;
      if (i == 0) begin
        wr_held[i] = u_book.pay_fwd ? u_book.pay_fwd_word : u_book.pay_rd_word;
      end else begin
        wr_held[i] = rsv_wpay_t'(u_book.u_wpay.mem[u_book.release_index+WPAY_W'(i)]);
      end
      wr_held_data[i] = wr_held[i].data;
      wr_held_row[i] = wr_held[i].row;
      wr_held_tagged[i] = u_book.wr_book[i].valid && wr_held_data[i][WTAG_W-1:0] == WR_TAG;
    end
  end

  always_comb begin
    if (checking && rst_n) begin
      for (int k = 0; k < NUM_PARTS; k++) begin
        for (int q = 0; q < QUADS; q++) begin
          for (int i = 0; i < HELD; i++) begin
            assert (u_book.mine[k][q][i] == mine_history[HELD-1-i][k][q]);
          end
        end
      end
      for (int i = 0; i < WN - 1; i++) begin
        assert (!u_book.rd_book[i].valid || granted(
            mine_history[HELD-1-i], u_book.rd_book[i].pay.part, u_book.rd_book[i].pay.quad
        ));
        assert (!u_book.wr_book[i].valid || granted(
            mine_history[HELD-1-i], u_book.wr_book[i].pay.part, u_book.wr_book[i].pay.quad
        ));
        assert (!(u_book.rd_book[i].valid && u_book.wr_book[i].valid
                  && u_book.rd_book[i].pay.part == u_book.wr_book[i].pay.part
                  && u_book.rd_book[i].pay.quad == u_book.wr_book[i].pay.quad));
        assert (!rd_held_tagged[i] || (rd_wait >= WAIT_W'(1)
                && 32'(rd_wait) + i + 1 <= REL_LAST
                && u_book.rd_book[i].pay.part == rd_watch.part
                && u_book.rd_book[i].pay.quad == rd_watch.quad
                && u_book.rd_book[i].pay.row == rd_watch.row));
        assert (!wr_held_tagged[i] || (wr_wait >= WAIT_W'(1)
                && 32'(wr_wait) + i + 1 <= REL_LAST
                && u_book.wr_book[i].pay.part == wr_watch.part
                && u_book.wr_book[i].pay.quad == wr_watch.quad
                && wr_held_row[i] == wr_watch.row && wr_held_data[i] == wr_watch_data));
      end
      assert ($countones({rd_held_tagged, rel_rd_tagged}) == 32'(rd_armed && !rd_released));
      assert ($countones({wr_held_tagged, rel_wr_tagged}) == 32'(wr_armed && !wr_released));
    end
  end

  // reachability
  always_comb begin
    if (checking && rst_n) begin
      cover (rel_rd_tagged && rel_wr_tagged);
      cover (rel_rd_valid && rel_wr_valid && rel_rd_part == rel_wr_part);
      cover (rd_released && rd_wait == WAIT_W'(REL_LAST));

      // sector 0 after a waiting W beat, a fresh W beat held for a read head not offered, and an
      // offered sector 0 held for a W beat not offered
      cover (u_book.w_first && rd_tagged && wr_tagged);
      cover (!u_book.w_first && rd_head.beat.first && !rd_offer && wr_offer && wr_valid && !wr_take
             && u_book.wr_found);
      cover (u_book.rd_yield && !wr_offer && rd_offer && rd_valid && !rd_take && u_book.rd_found);
    end
  end

endmodule
