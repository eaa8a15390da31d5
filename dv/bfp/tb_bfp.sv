module tb_bfp
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // encoder
    input logic enc_in_valid,
    input logic enc_in_elem8,
    input logic [DATA_W-1:0] enc_in_block,
    output logic enc_out_valid,
    output logic enc_out_elem8,
    output logic [HALF_W-1:0] enc_out_half,
    output logic [7:0] enc_latency,

    // decoder, fed by the encoder when dec_loop is set
    input logic dec_loop,
    input logic dec_in_elem8,
    input logic [HALF_W-1:0] dec_in_half,
    output logic [DATA_W-1:0] dec_out_block
);

  assign enc_latency = 8'(BFP_ENC_LAT);

  glg_bfp_enc u_enc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(enc_in_valid),
      .in_elem8(enc_in_elem8),
      .in_block(enc_in_block),
      .out_valid(enc_out_valid),
      .out_elem8(enc_out_elem8),
      .out_half(enc_out_half)
  );

  glg_bfp_dec u_dec (
      .in_elem8 (dec_loop ? enc_out_elem8 : dec_in_elem8),
      .in_half  (dec_loop ? enc_out_half : dec_in_half),
      .out_block(dec_out_block)
  );

endmodule
