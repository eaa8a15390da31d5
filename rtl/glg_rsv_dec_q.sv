module glg_rsv_dec_q
  import glg_rsv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic push_pend,
    input logic push_guess,
    input rsv_sector_t push_data,
    input logic pop,
    input logic commit,
    input logic rollback,
    input logic guess_rollback,
    output logic head_valid,
    output logic head_guess,
    output rsv_sector_t head,
    output logic [DEC_CNT_W-1:0] count
);

  localparam int PTR_W = $clog2(DEC_DEPTH);

  rsv_sector_t slots[DEC_DEPTH];
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] wr_ptr;
  logic [DEC_CNT_W-1:0] pend_count;
  logic [DEC_CNT_W-1:0] guess_count;
  logic [DEC_CNT_W-1:0] drop_count;
  logic do_push;

  // the tail holds the pending burst, then the guesses behind it, and each group is
  // dropped from the tail; a rollback of the pending burst takes the guesses with it
  assign drop_count = rollback ? pend_count + guess_count : (guess_rollback ? guess_count : '0);
  assign do_push = push && !(rollback && (push_pend || push_guess)) && !(guess_rollback && push_guess);
  assign head_valid = count != '0;
  assign head_guess = count != '0 && count == guess_count;
  assign head = slots[rd_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count <= '0;
      pend_count <= '0;
      guess_count <= '0;
    end else begin
      if (pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end

      wr_ptr <= wr_ptr - PTR_W'(drop_count) + PTR_W'(do_push);

      count  <= count + DEC_CNT_W'(do_push) - DEC_CNT_W'(pop) - drop_count;

      if (rollback || commit) begin
        pend_count <= '0;
      end else if (do_push && push_pend) begin
        pend_count <= pend_count + 1'b1;
      end

      if (rollback || guess_rollback) begin
        guess_count <= '0;
      end else begin
        guess_count <= guess_count + DEC_CNT_W'(do_push && push_guess) -
            DEC_CNT_W'(pop && head_guess);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) begin
      slots[wr_ptr] <= push_data;
    end
  end

endmodule
