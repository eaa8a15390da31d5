module glg_bfp_enc
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_elem8,
    input logic [DATA_W-1:0] in_block,
    output logic out_valid,
    output logic out_elem8,
    output logic [HALF_W-1:0] out_half
);

  // a 32-bit lane is one component of an 8-byte element block, or two of a 4-byte one
  localparam int LANE_W = 32;
  localparam int LANES = DATA_W / LANE_W;
  localparam int NARROW_W = LANE_W / 2;
  localparam int NARROW_M = 7;
  localparam int WIDE_M = 15;
  localparam int NARROW_EMAX = NARROW_W - NARROW_M;
  localparam int WIDE_EMAX = LANE_W - WIDE_M;
  localparam int NARROW_EXPONENT_W = 4;
  localparam int EXPONENT_W = 5;
  localparam int SUM_W = NARROW_M + 1;
  localparam int LOW_BITS_W = SUM_W + 1;
  localparam logic [NARROW_M-1:0] NARROW_TOP = NARROW_M'((1 << (NARROW_M - 1)) - 1);
  localparam logic [EXPONENT_W-1:0] WIDE_HIGH_SHIFT = EXPONENT_W'(SUM_W);
  localparam logic [EXPONENT_W-1:0] NARROW_HIGH_SHIFT = EXPONENT_W'(NARROW_W);
  localparam logic [WIDE_M-1:0] WIDE_TOP = WIDE_M'((1 << (WIDE_M - 1)) - 1);

  logic [NARROW_W-1:0] low_redundant;
  logic [NARROW_W-2:0] high_redundant;
  logic [NARROW_W-2:0] narrow_mask;
  logic [LANE_W-2:0] wide_mask;
  logic [EXPONENT_W-1:0] narrow_exponent;
  logic [EXPONENT_W-1:0] wide_exponent;
  logic [EXPONENT_W-1:0] exponent;

  logic stage_valid;
  logic stage_elem8;
  logic [DATA_W-1:0] stage_block;
  logic [EXPONENT_W-1:0] stage_exponent;
  logic [EXPONENT_W-1:0] stage_high_shift;
  logic stage_high_round;

  logic [LANES-1:0][1:0][NARROW_M-1:0] narrow_mantissa;
  logic [LANES-1:0][WIDE_M-1:0] wide_mantissa;
  logic [HALF_W-1:0] narrow_half;
  logic [HALF_W-1:0] wide_half;

  // sign-redundancy masks, bit i set when some component needs more than i + 1 bits
  always_comb begin
    low_redundant  = '0;
    high_redundant = '0;
    for (int l = 0; l < LANES; l++) begin
      low_redundant |= in_block[l*LANE_W+:NARROW_W] ^ in_block[l*LANE_W+1+:NARROW_W];
      high_redundant |= in_block[l*LANE_W+NARROW_W+:NARROW_W-1]
          ^ in_block[l*LANE_W+NARROW_W+1+:NARROW_W-1];
    end
  end

  assign narrow_mask = low_redundant[NARROW_W-2:0] | high_redundant;
  assign wide_mask   = {high_redundant, low_redundant};

  // exponent from the top set mask bit
  always_comb begin
    narrow_exponent = '0;
    for (int e = 1; e <= NARROW_EMAX; e++) begin
      if (narrow_mask[NARROW_M+e-2]) narrow_exponent = EXPONENT_W'($unsigned(e));
    end
    wide_exponent = '0;
    for (int e = 1; e <= WIDE_EMAX; e++) begin
      if (wide_mask[WIDE_M+e-2]) wide_exponent = EXPONENT_W'($unsigned(e));
    end
  end

  assign exponent = in_elem8 ? wide_exponent : narrow_exponent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= in_valid;
    end
  end

  // The upper byte of each lane is read with its own shift. For 8-byte elements it
  // continues the lower byte (mantissa bits 14:8), and for 4-byte elements it starts
  // at the upper component's rounding bit.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_elem8 <= in_elem8;
      stage_block <= in_block;
      stage_exponent <= exponent;
      stage_high_shift <= exponent + (in_elem8 ? WIDE_HIGH_SHIFT : NARROW_HIGH_SHIFT);
      stage_high_round <= !in_elem8 && exponent != '0;
    end
  end

  // shift, round and saturate
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [LANE_W:0] padded;
    logic [LOW_BITS_W-1:0] low_bits;
    logic [SUM_W-1:0] high_bits;
    logic [SUM_W-1:0] low_operand;
    logic [SUM_W-1:0] high_operand;
    logic [SUM_W:0] low_sum;
    logic high_carry;
    logic [SUM_W-1:0] high_sum;
    logic [2*SUM_W-1:0] wide_sum;

    // a zero below the lane brings the rounding bit x[e - 1] to bit 0 of a shift by e
    assign padded = {stage_block[l*LANE_W+:LANE_W], 1'b0};
    assign low_bits = LOW_BITS_W'(padded >> stage_exponent);
    assign high_bits = SUM_W'(padded >> stage_high_shift);

    // one 16-bit add for 8-byte elements, two 8-bit adds for 4-byte ones
    assign low_operand = {stage_elem8 ? low_bits[SUM_W] : low_bits[SUM_W-1], low_bits[SUM_W-1:1]};
    assign high_operand = {high_bits[SUM_W-1], high_bits[SUM_W-1:1]};
    assign low_sum = {1'b0, low_operand} + (SUM_W + 1)'(low_bits[0]);
    assign high_carry = stage_elem8 ? low_sum[SUM_W] : high_bits[0] && stage_high_round;
    assign high_sum = high_operand + SUM_W'(high_carry);
    assign wide_sum = {high_sum, low_sum[SUM_W-1:0]};

    // a sum of 2^(M-1) is the only one past the mantissa range
    assign narrow_mantissa[l][0] = low_sum[SUM_W-1-:2] == 2'b01 ? NARROW_TOP :
        low_sum[NARROW_M-1:0];
    assign narrow_mantissa[l][1] = high_sum[SUM_W-1-:2] == 2'b01 ? NARROW_TOP :
        high_sum[NARROW_M-1:0];
    assign wide_mantissa[l] = wide_sum[2*SUM_W-1-:2] == 2'b01 ? WIDE_TOP : wide_sum[WIDE_M-1:0];
  end

  // pack
  always_comb begin
    narrow_half = '0;
    wide_half = '0;
    narrow_half[NARROW_EXPONENT_W-1:0] = stage_exponent[NARROW_EXPONENT_W-1:0];
    wide_half[EXPONENT_W-1:0] = stage_exponent;
    for (int l = 0; l < LANES; l++) begin
      for (int h = 0; h < 2; h++) begin
        narrow_half[NARROW_EXPONENT_W+(2*l+h)*NARROW_M+:NARROW_M] = narrow_mantissa[l][h];
      end
      wide_half[EXPONENT_W+l*WIDE_M+:WIDE_M] = wide_mantissa[l];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      out_elem8 <= stage_elem8;
      out_half  <= stage_elem8 ? wide_half : narrow_half;
    end
  end

endmodule
