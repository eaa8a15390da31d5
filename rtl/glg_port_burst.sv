module glg_port_burst
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // new burst
    input logic load,
    input logic [ADDR_W-1:0] load_addr,
    input logic [AXI_LEN_W-1:0] load_len,
    input logic [AXI_SIZE_W-1:0] load_size,
    input logic [AXI_BURST_W-1:0] load_burst,
    output logic load_ready,

    // current beat
    output logic beat_valid,
    input logic beat_take,
    output logic [ADDR_W-1:0] beat_addr,
    output logic beat_first,
    output logic beat_last,
    output logic [5:0] beat_bytes
);

  localparam logic [AXI_BURST_W-1:0] BURST_FIXED = 2'b00;
  localparam logic [AXI_BURST_W-1:0] BURST_WRAP = 2'b10;
  localparam logic [AXI_SIZE_W-1:0] MAX_SIZE = AXI_SIZE_W'(SECTOR_LOG2);
  localparam int WRAP_W = 13;

  logic [AXI_LEN_W-1:0] remaining;
  logic [AXI_SIZE_W-1:0] size;
  logic [AXI_BURST_W-1:0] burst;
  logic [WRAP_W-1:0] wrap_mask;
  logic [5:0] step;
  logic [5:0] size_mask;
  logic [ADDR_W-1:0] incr_addr;
  logic [ADDR_W-1:0] next_addr;
  logic [AXI_SIZE_W-1:0] load_size_clamped;
  logic [5:0] load_size_mask;
  logic advance;

  // sizes above the data width count as the data width
  assign load_size_clamped = (load_size > MAX_SIZE) ? MAX_SIZE : load_size;
  assign load_size_mask = 6'((7'd1 << load_size_clamped) - 7'd1);

  assign step = 6'((7'd1 << size) & 7'h3f);
  assign size_mask = 6'((7'd1 << size) - 7'd1);
  assign beat_last = remaining == '0;
  assign beat_bytes = BEAT_BYTES_W'((7'd1 << size) - {1'b0, beat_addr[5:0] & size_mask});
  assign advance = beat_valid && beat_take;
  assign load_ready = !beat_valid || (advance && beat_last);

  // next beat address
  always_comb begin
    incr_addr = {beat_addr[ADDR_W-1:6], beat_addr[5:0] & ~size_mask} + ADDR_W'(step);
    case (burst)
      BURST_FIXED: next_addr = beat_addr;
      BURST_WRAP:
      next_addr = {
        beat_addr[ADDR_W-1:WRAP_W],
        (beat_addr[WRAP_W-1:0] & ~wrap_mask) | (incr_addr[WRAP_W-1:0] & wrap_mask)
      };
      default: next_addr = incr_addr;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else if (load && load_ready) begin
      beat_valid <= 1'b1;
    end else if (advance && beat_last) begin
      beat_valid <= 1'b0;
    end
  end

  // beat state, loaded with the burst
  always_ff @(posedge clk) begin
    if (load && load_ready) begin
      beat_addr <= load_addr;
      beat_first <= 1'b1;
      remaining <= load_len;
      size <= load_size_clamped;
      burst <= load_burst;
      wrap_mask <= (WRAP_W'(load_len) << load_size_clamped) | WRAP_W'(load_size_mask);
    end else if (advance) begin
      beat_addr  <= next_addr;
      beat_first <= 1'b0;
      remaining  <= remaining - 1'b1;
    end
  end

endmodule
