module glg_ecc_dec
  import glg_pkg::*;
(
    input logic [CODE_W-1:0] code,
    output logic [GRANULE_W-1:0] data,
    output logic single,
    output logic uncorrectable,
    output logic poison_code
);

  logic [CHECK_W-1:0] expected;
  logic [CHECK_W-1:0] syndrome;
  logic [GRANULE_W-1:0] flip;
  logic check_bit_error;

  glg_ecc_enc u_enc (
      .data (code[GRANULE_W-1:0]),
      .check(expected)
  );

  assign syndrome = expected ^ code[CODE_W-1:GRANULE_W];

  // data bit columns come from the encoder itself
  for (genvar i = 0; i < GRANULE_W; i++) begin : g_column
    logic [CHECK_W-1:0] column;

    glg_ecc_enc u_column (
        .data (GRANULE_W'(1) << i),
        .check(column)
    );

    assign flip[i] = syndrome == column;
  end

  assign check_bit_error = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign data = code[GRANULE_W-1:0] ^ flip;
  assign single = check_bit_error || (|flip);
  assign uncorrectable = (syndrome != '0) && !single;
  assign poison_code = &syndrome;

endmodule
