module glg_bfp_enc_chk
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid,
    input logic out_elem8,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the bits above the last mantissa are checked
    input logic [HALF_W-1:0] out_half
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int NARROW_USED = 16 * 7 + 4;
  localparam int WIDE_USED = 8 * 15 + 5;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A $past value in the first cycle after a reset of one cycle still comes from before the
  // reset, so the properties that sample the cycle before are off in that cycle.
  logic past_rst_n;

  always_ff @(posedge clk) begin
    past_rst_n <= rst_n;
  end

  // in_valid of the last cycles, emptied by reset like the pipeline
  logic [BFP_ENC_LAT-1:0] in_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_history <= '0;
    end else begin
      in_history <= BFP_ENC_LAT'({in_history, in_valid});
    end
  end

  valid_latency :
  assert property (out_valid == in_history[BFP_ENC_LAT-1]);

  unused_zero :
  assert property (out_valid |-> (out_elem8 ? out_half[HALF_W-1:WIDE_USED] == '0 :
      out_half[HALF_W-1:NARROW_USED] == '0));

  c_size_change :
  cover property (disable iff (!rst_n || !past_rst_n) out_valid && $past(
      out_valid
  ) && out_elem8 != $past(
      out_elem8
  ));

endmodule

bind glg_bfp_enc glg_bfp_enc_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .out_valid(out_valid),
    .out_elem8(out_elem8),
    .out_half(out_half)
);
