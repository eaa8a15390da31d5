module glg_port_rsv_chk
  import glg_pkg::*;
#(
    parameter  int PORT   = 0,
    localparam int WINDOW = RSV_BOOK_MAX - RSV_BOOK_MIN + 1,
    localparam int SEL_W  = $clog2(WINDOW)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic arvalid,
    input logic arready,
    input logic first_at_head,
    input logic awready,
    input logic wvalid,
    input logic wready,
    input logic wlast,
    input logic last_at_head,
    input logic rvalid,
    input logic rready,
    input logic [ID_W-1:0] rid,
    input logic [DATA_W-1:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic [RUSER_W-1:0] ruser,
    input logic bvalid,
    input logic bready,
    input logic [ID_W-1:0] bid,
    input logic [1:0] bresp,
    input grant_t [NUM_PARTS-1:0] grant,
    input logic rel_rd_valid,
    input logic [PART_W-1:0] rel_rd_part,
    input logic [QUAD_W-1:0] rel_rd_quad,
    input logic rel_wr_valid,
    input logic [PART_W-1:0] rel_wr_part,
    input logic [QUAD_W-1:0] rel_wr_quad,
    input logic rsp_valid,
    input logic rsp_expect,
    input logic load_fault,
    input logic rd_book,
    input logic [SEL_W-1:0] rd_book_sel,
    input logic wr_book,
    input logic [SEL_W-1:0] wr_book_sel
);

  // grants of the bank cycle now being released, seen at the input ten cycles ago
  localparam int GRANT_AGE = GRANT_LEAD - GRANT_PIPE - RSV_REQ_LEAD;

  grant_t [NUM_PARTS-1:0] history[GRANT_AGE];
  logic [GRANT_AGE-1:0] history_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_valid <= '0;
    end else begin
      history_valid <= {history_valid[GRANT_AGE-2:0], 1'b1};
    end
    history[0] <= grant;
    for (int i = 1; i < GRANT_AGE; i++) begin
      history[i] <= history[i-1];
    end
  end

  function automatic logic owned(input grant_t [NUM_PARTS-1:0] g, input logic [PART_W-1:0] k,
                                 input logic [QUAD_W-1:0] q);
    for (int i = 0; i < NUM_PARTS; i++) begin
      if (k == PART_W'($unsigned(i))) begin
        return g[i].valid[q] && g[i].owner[q] == PORT_W'($unsigned(PORT));
      end
    end
    return 1'b0;
  endfunction

  // axi output channels
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast, ruser}
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ));

  a_ar_first :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && arready |-> first_at_head);

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && wready |-> wlast == last_at_head);

  a_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !arready && !awready);

  // bookings stay on own grants, unless a fault test corrupts the booking window
  bit faults;

  initial faults = $test$plusargs("glg_faults");

  a_rd_granted :
  assert property (@(posedge clk) disable iff (!rst_n || faults)
    rel_rd_valid && history_valid[GRANT_AGE-1] |->
      owned(
      history[GRANT_AGE-1], rel_rd_part, rel_rd_quad
  ));

  a_wr_granted :
  assert property (@(posedge clk) disable iff (!rst_n || faults)
    rel_wr_valid && history_valid[GRANT_AGE-1] |->
      owned(
      history[GRANT_AGE-1], rel_wr_part, rel_wr_quad
  ));

  a_rd_wr_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_rd_valid && rel_wr_valid && rel_rd_part == rel_wr_part |-> rel_rd_quad != rel_wr_quad);

  // a sector booked at offset s of the window is released s + 1 cycles later, so the
  // releases due are a shift register of the bookings
  logic [WINDOW:0] rd_due;
  logic [WINDOW:0] wr_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_due <= '0;
      wr_due <= '0;
    end else begin
      rd_due <= (rd_due >> 1) | ((WINDOW + 1)'(rd_book) << rd_book_sel);
      wr_due <= (wr_due >> 1) | ((WINDOW + 1)'(wr_book) << wr_book_sel);
    end
  end

  a_rd_book_once :
  assert property (@(posedge clk) disable iff (!rst_n) rd_book |-> !rd_due[rd_book_sel+1]);

  a_wr_book_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_book |-> !wr_due[wr_book_sel+1]);

  a_rd_released :
  assert property (@(posedge clk) disable iff (!rst_n) rel_rd_valid == rd_due[0]);

  a_wr_released :
  assert property (@(posedge clk) disable iff (!rst_n) rel_wr_valid == wr_due[0]);

  // returns arrive exactly when expected and are in place when due
  a_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == rsp_expect);

  a_ret_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !load_fault);

endmodule

bind glg_port_rsv glg_port_rsv_chk #(
    .PORT(PORT)
) u_glg_port_rsv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .arvalid(arvalid),
    .arready(arready),
    .first_at_head(rd_head.beat.first),
    .awready(awready),
    .wvalid(wvalid),
    .wready(wready),
    .wlast(wlast),
    .last_at_head(wr_head.beat.last),
    .rvalid(rvalid),
    .rready(rready),
    .rid(rid),
    .rdata(rdata),
    .rresp(rresp),
    .rlast(rlast),
    .ruser(ruser),
    .bvalid(bvalid),
    .bready(bready),
    .bid(bid),
    .bresp(bresp),
    .grant(grant),
    .rel_rd_valid(rel_rd_valid),
    .rel_rd_part(rel_rd_part),
    .rel_rd_quad(rel_rd_quad),
    .rel_wr_valid(rel_wr_valid),
    .rel_wr_part(rel_wr_part),
    .rel_wr_quad(rel_wr_quad),
    .rsp_valid(rsp_valid),
    .rsp_expect(rd_ret_expect),
    .load_fault(rd_load_fault),
    .rd_book(u_book.rd_book_now),
    .rd_book_sel(u_book.rd_sel),
    .wr_book(u_book.wr_book_now),
    .wr_book_sel(u_book.wr_sel)
);
