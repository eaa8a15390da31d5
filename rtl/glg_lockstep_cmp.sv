module glg_lockstep_cmp
  import glg_pkg::*;
#(
    parameter int WIDTH = 1,
    parameter int BASE  = 0
) (
    input logic clk,
    input logic rst_n,

    // main copy's values through their pipe, and the copy's own
    input logic [WIDTH-1:0] main_value,
    input logic [WIDTH-1:0] copy_value,

    // self-test: flip bit inject_index - BASE on the copy's side
    input logic inject,
    input logic [SAFE_INDEX_W-1:0] inject_index,

    // rst_n high in this cycle and the LOCKSTEP_DELAY before it
    output logic enable,
    output logic mismatch
);

  // The copy and both pipes hold values from before reset until rst_n has been high
  // for LOCKSTEP_DELAY cycles, so compare only after that.
  logic [LOCKSTEP_DELAY-1:0] rst_history;

  always_ff @(posedge clk) begin
    rst_history <= {rst_history[LOCKSTEP_DELAY-2:0], rst_n};
  end

  assign enable = rst_n && (&rst_history);

  // self-test bit
  // one bit wider, so that an index below BASE comes out negative
  logic [SAFE_INDEX_W:0] offset;
  logic in_range;
  logic [WIDTH-1:0] flip;

  assign offset   = {1'b0, inject_index} - (SAFE_INDEX_W + 1)'(BASE);
  assign in_range = inject && !offset[SAFE_INDEX_W] && offset < (SAFE_INDEX_W + 1)'(WIDTH);

  always_comb begin
    flip = '0;
    for (int i = 0; i < WIDTH; i++) begin
      flip[i] = in_range && offset == (SAFE_INDEX_W + 1)'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mismatch <= 1'b0;
    end else begin
      mismatch <= enable && (main_value != (copy_value ^ flip));
    end
  end

endmodule
