module glg_bfp_dec
  import glg_pkg::*;
(
    input logic in_elem8,
    /* verilator lint_off UNUSEDSIGNAL */
    // the bits above the last mantissa are ignored
    input logic [HALF_W-1:0] in_half,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [DATA_W-1:0] out_block
);

  localparam int NARROW_W = 16;
  localparam int WIDE_W = 32;
  localparam int NARROWS = DATA_W / NARROW_W;
  localparam int WIDES = DATA_W / WIDE_W;
  localparam int NARROW_M = 7;
  localparam int WIDE_M = 15;
  localparam int NARROW_EXPONENT_W = 4;
  localparam int WIDE_EXPONENT_W = 5;
  localparam logic [NARROW_EXPONENT_W-1:0] NARROW_EMAX = NARROW_EXPONENT_W'(NARROW_W - NARROW_M);
  localparam logic [WIDE_EXPONENT_W-1:0] WIDE_EMAX = WIDE_EXPONENT_W'(WIDE_W - WIDE_M);

  logic [NARROW_EXPONENT_W-1:0] narrow_field;
  logic [WIDE_EXPONENT_W-1:0] wide_field;
  logic [NARROW_EXPONENT_W-1:0] narrow_exponent;
  logic [WIDE_EXPONENT_W-1:0] wide_exponent;
  logic [NARROWS-1:0][NARROW_W-1:0] narrow_block;
  logic [WIDES-1:0][WIDE_W-1:0] wide_block;

  assign narrow_field = in_half[NARROW_EXPONENT_W-1:0];
  assign wide_field = in_half[WIDE_EXPONENT_W-1:0];

  // only a half written through dram linear can hold a field above emax
  assign narrow_exponent = narrow_field > NARROW_EMAX ? NARROW_EMAX : narrow_field;
  assign wide_exponent = wide_field > WIDE_EMAX ? WIDE_EMAX : wide_field;

  for (genvar j = 0; j < NARROWS; j++) begin : g_narrow
    logic [NARROW_M-1:0] mantissa;
    assign mantissa = in_half[NARROW_EXPONENT_W+j*NARROW_M+:NARROW_M];
    assign narrow_block[j] = $unsigned(NARROW_W'($signed(mantissa))) << narrow_exponent;
  end

  for (genvar j = 0; j < WIDES; j++) begin : g_wide
    logic [WIDE_M-1:0] mantissa;
    assign mantissa = in_half[WIDE_EXPONENT_W+j*WIDE_M+:WIDE_M];
    assign wide_block[j] = $unsigned(WIDE_W'($signed(mantissa))) << wide_exponent;
  end

  assign out_block = in_elem8 ? wide_block : narrow_block;

endmodule
