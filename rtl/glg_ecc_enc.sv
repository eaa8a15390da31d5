module glg_ecc_enc
  import glg_pkg::*;
(
    input  logic [GRANULE_W-1:0] data,
    output logic [  CHECK_W-1:0] check
);

  // hsiao (39,32): data bit i has a distinct weight-3 column
  localparam logic [CHECK_W-1:0][GRANULE_W-1:0] CHECK_MASK = {
    32'hDAD2_3488,
    32'hB4A9_2A44,
    32'h6D64_9920,
    32'hE31C_4712,
    32'h1F03_C0F1,
    32'h00FF_C00F,
    32'h0000_3FFF
  };

  always_comb begin
    for (int c = 0; c < CHECK_W; c++) begin
      check[c] = ^(data & CHECK_MASK[c]);
    end
  end

endmodule
