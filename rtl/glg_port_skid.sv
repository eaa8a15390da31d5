module glg_port_skid #(
    parameter int WIDTH = 8,
    parameter int RESET_BITS = 0
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    output logic in_ready,
    input logic [WIDTH-1:0] in_data,

    output logic out_valid,
    input logic out_ready,
    output logic [WIDTH-1:0] out_data,

    // the entry held behind the output register
    output logic held_valid,
    output logic [WIDTH-1:0] held_data
);

  logic skid_valid;
  logic [WIDTH-1:0] skid_data;
  logic in_fire;
  logic out_load;

  assign in_ready = !skid_valid;
  assign in_fire  = in_valid && in_ready;
  assign out_load = out_ready || !out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (out_load) begin
      out_valid  <= skid_valid || in_fire;
      skid_valid <= 1'b0;
    end else if (in_fire) begin
      skid_valid <= 1'b1;
    end
  end

  logic [WIDTH-1:0] out_next;

  assign out_next = skid_valid ? skid_data : in_data;

  always_ff @(posedge clk) begin
    if (!out_load && in_fire) begin
      skid_data <= in_data;
    end
  end

  assign held_valid = skid_valid;
  assign held_data  = skid_data;

  // The top RESET_BITS of the output register are reset, for a field that must read zero
  // while the register is empty, also right after a reset of one cycle.
  localparam int KEEP_BITS = WIDTH - RESET_BITS;

  if (RESET_BITS > 0) begin : g_reset_bits
    logic [RESET_BITS-1:0] out_reset;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_reset <= '0;
      end else if (out_load) begin
        out_reset <= out_next[WIDTH-1:KEEP_BITS];
      end
    end

    assign out_data[WIDTH-1:KEEP_BITS] = out_reset;
  end

  if (KEEP_BITS > 0) begin : g_keep_bits
    logic [KEEP_BITS-1:0] out_keep;

    always_ff @(posedge clk) begin
      if (out_load) begin
        out_keep <= out_next[KEEP_BITS-1:0];
      end
    end

    assign out_data[KEEP_BITS-1:0] = out_keep;
  end

endmodule
