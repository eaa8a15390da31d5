// replaces the behavioural model of the same name in the synthesis file list
/* verilator lint_off DECLFILENAME */
module glg_sram_1p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 78,
    parameter int SEGMENTS = 1,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int SEGMENT_W = WIDTH / SEGMENTS
) (
    input logic clk,
    input logic en,
    input logic [SEGMENTS-1:0] we,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // macro choice
  typedef enum int {
    KIND_FLOPS,
    KIND_2048X39,
    KIND_256X34
  } kind_e;

  // arrays this small cost less as flops than as a macro
  localparam int FLOP_BITS = 2048;

  localparam kind_e KIND = (DEPTH * WIDTH <= FLOP_BITS) ? KIND_FLOPS :
                           (DEPTH > 256) ? KIND_2048X39 : KIND_256X34;
  localparam int MACRO_DEPTH = (KIND == KIND_2048X39) ? 2048 : 256;
  localparam int MACRO_WIDTH = (KIND == KIND_2048X39) ? 39 : 34;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int MACRO_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int MACRO_COLS = (SEGMENT_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_SEL_W = (MACRO_ROWS > 1) ? $clog2(MACRO_ROWS) : 1;
  localparam int PAD_W = MACRO_COLS * MACRO_WIDTH;

  if (KIND == KIND_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        for (int s = 0; s < SEGMENTS; s++) begin
          if (we[s]) begin
            mem[addr][s*SEGMENT_W+:SEGMENT_W] <= wdata[s*SEGMENT_W+:SEGMENT_W];
          end
        end
        if (we == '0) begin
          rdata <= mem[addr];
        end
      end
    end
  end else begin : g_macros
    logic reading;
    logic [ROW_SEL_W-1:0] row_sel;
    logic [ROW_SEL_W-1:0] read_row;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [MACRO_ROWS-1:0][SEGMENTS-1:0][PAD_W-1:0] macro_rdata;

    assign reading = en && (we == '0);

    // the output mux follows the row of the last read, because the
    // macros hold their output between reads
    if (MACRO_ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_SEL_W'(addr >> MACRO_ADDR_W);

      always_ff @(posedge clk) begin
        if (reading) begin
          read_row <= row_sel;
        end
      end
    end else begin : g_one_row
      assign row_sel  = '0;
      assign read_row = '0;
    end

    if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_cut
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : g_addr_pad
      assign macro_addr = MACRO_ADDR_W'(addr);
    end

    for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
      logic [PAD_W-1:0] segment_wdata;

      assign segment_wdata = PAD_W'(wdata[s*SEGMENT_W+:SEGMENT_W]);
      assign rdata[s*SEGMENT_W+:SEGMENT_W] = macro_rdata[read_row][s][SEGMENT_W-1:0];

      for (genvar r = 0; r < MACRO_ROWS; r++) begin : g_row
        // a segment not written in a write cycle stays idle so that its
        // macros keep their read data, as the behavioural model does
        logic enable;

        assign enable = (row_sel == ROW_SEL_W'(r)) && (reading || (en && we[s]));

        for (genvar c = 0; c < MACRO_COLS; c++) begin : g_col
          if (KIND == KIND_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(enable),
                .we_in(we[s]),
                .addr_in(macro_addr),
                .wd_in(segment_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(macro_rdata[r][s][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk(clk),
                .ce_in(enable),
                .we_in(we[s]),
                .addr_in(macro_addr),
                .wd_in(segment_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(macro_rdata[r][s][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end
    end
  end

endmodule
