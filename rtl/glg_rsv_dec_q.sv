module glg_rsv_dec_q
  import glg_rsv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic push_spec,
    input rsv_sector_t push_data,
    input logic pop,
    input logic claim,
    input logic [DEC_CNT_W-1:0] claim_keep,
    input logic rollback,
    output logic head_valid,
    output rsv_sector_t head,
    output logic [DEC_CNT_W-1:0] count,
    output logic [DEC_CNT_W-1:0] spec_count
);

  localparam int PTR_W = $clog2(DEC_DEPTH);

  rsv_sector_t slots[DEC_DEPTH];
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] wr_ptr;
  logic [DEC_CNT_W-1:0] drop_count;
  logic do_push;
  logic spec_in;

  // The speculative entries sit at the tail and are dropped from there. A claim turns every
  // entry but the last claim_keep into committed ones.
  assign drop_count = rollback ? spec_count : '0;
  assign do_push = push && !(rollback && push_spec);
  assign spec_in = do_push && push_spec;
  assign head_valid = count != '0;
  assign head = slots[rd_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count <= '0;
      spec_count <= '0;
    end else begin
      if (pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end

      wr_ptr <= wr_ptr - PTR_W'(drop_count) + PTR_W'(do_push);

      count  <= count + DEC_CNT_W'(do_push) - DEC_CNT_W'(pop) - drop_count;

      if (rollback) begin
        spec_count <= '0;
      end else if (claim) begin
        spec_count <= claim_keep + DEC_CNT_W'(spec_in);
      end else begin
        spec_count <= spec_count + DEC_CNT_W'(spec_in);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) begin
      slots[wr_ptr] <= push_data;
    end
  end

endmodule
