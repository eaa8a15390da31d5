module glg_rsv_dec_q
  import glg_rsv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic push_pend,
    input rsv_sector_t push_data,
    input logic pop,
    input logic commit,
    input logic rollback,
    output logic head_valid,
    output rsv_sector_t head,
    output logic [DEC_CNT_W-1:0] count
);

  localparam int PTR_W = $clog2(DEC_DEPTH);

  rsv_sector_t slots[DEC_DEPTH];
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] wr_ptr;
  logic [DEC_CNT_W-1:0] pend_count;
  logic do_push;

  // pending entries are the tail of the queue, dropped together on rollback
  assign do_push = push && !(rollback && push_pend);
  assign head_valid = count != '0;
  assign head = slots[rd_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count <= '0;
      pend_count <= '0;
    end else begin
      if (pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end

      wr_ptr <= wr_ptr - (rollback ? PTR_W'(pend_count) : '0) + PTR_W'(do_push);

      count  <= count + DEC_CNT_W'(do_push) - DEC_CNT_W'(pop) - (rollback ? pend_count : '0);

      if (rollback || commit) begin
        pend_count <= '0;
      end else if (do_push && push_pend) begin
        pend_count <= pend_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) begin
      slots[wr_ptr] <= push_data;
    end
  end

endmodule
