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

  // behavioural model, with one macro column per segment because the macros
  // have no bit write mask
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

endmodule
