// replaces the behavioural model of the same name in the synthesis file list
/* verilator lint_off DECLFILENAME */
module glg_sram_1r1w #(
    parameter  int DEPTH  = 32,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  // macro choice
  typedef enum int {
    KIND_FLOPS,
    KIND_64X64,
    KIND_128X64
  } kind_e;

  // arrays this small cost less as flops than as a macro
  localparam int FLOP_BITS = 2048;

  localparam kind_e KIND = (DEPTH * WIDTH <= FLOP_BITS) ? KIND_FLOPS :
                           (DEPTH > 64) ? KIND_128X64 : KIND_64X64;
  localparam int MACRO_DEPTH = (KIND == KIND_128X64) ? 128 : 64;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int MACRO_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int MACRO_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_SEL_W = (MACRO_ROWS > 1) ? $clog2(MACRO_ROWS) : 1;
  localparam int PAD_W = MACRO_COLS * MACRO_WIDTH;

  if (KIND == KIND_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
      if (rd_en) rd_data <= mem[rd_addr];
    end
  end else begin : g_macros
    logic [ROW_SEL_W-1:0] wr_row;
    logic [ROW_SEL_W-1:0] rd_row;
    logic [ROW_SEL_W-1:0] read_row;
    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [PAD_W-1:0] padded_wdata;
    logic [MACRO_ROWS-1:0][PAD_W-1:0] macro_rdata;

    assign padded_wdata = PAD_W'(wr_data);

    if (MACRO_ROWS > 1) begin : g_row_sel
      assign wr_row = ROW_SEL_W'(wr_addr >> MACRO_ADDR_W);
      assign rd_row = ROW_SEL_W'(rd_addr >> MACRO_ADDR_W);

      always_ff @(posedge clk) begin
        if (rd_en) begin
          read_row <= rd_row;
        end
      end

      assign rd_data = macro_rdata[read_row][WIDTH-1:0];
    end else begin : g_one_row
      assign wr_row   = '0;
      assign rd_row   = '0;
      assign read_row = '0;
      assign rd_data  = macro_rdata[read_row][WIDTH-1:0];
    end

    if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_cut
      assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
    end else begin : g_addr_pad
      assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
      assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);
    end

    for (genvar r = 0; r < MACRO_ROWS; r++) begin : g_row
      logic write;
      logic read;

      assign write = wr_en && (wr_row == ROW_SEL_W'(r));
      assign read  = rd_en && (rd_row == ROW_SEL_W'(r));

      for (genvar c = 0; c < MACRO_COLS; c++) begin : g_col
        if (KIND == KIND_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk(clk),
              .rclk(clk),
              .wen_in(write),
              .ren_in(read),
              .waddr_in(macro_wr_addr),
              .raddr_in(macro_rd_addr),
              .wdata_in(padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rdata_out(macro_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk(clk),
              .rclk(clk),
              .wen_in(write),
              .ren_in(read),
              .waddr_in(macro_wr_addr),
              .raddr_in(macro_rd_addr),
              .wdata_in(padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rdata_out(macro_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end

endmodule
