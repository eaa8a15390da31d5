module glg_rsv_agu
  import glg_pkg::*;
  import glg_rsv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic start,
    input rsv_burst_t start_burst,
    input logic step,
    output logic busy,
    output rsv_beat_t beat,
    output logic [ADDR_W-1:0] beat_addr
);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [2:0] SIZE_MAX = 3'(SECTOR_LOG2);

  logic [ID_W-1:0] id_q;
  logic [7:0] len_q;
  logic [2:0] size_q;
  logic [1:0] burst_q;
  logic atomic_q;
  logic epoch_q;
  logic [ADDR_W-1:0] addr_q;
  logic [7:0] left_q;
  logic first_q;

  logic [ADDR_W-1:0] size_bytes;
  logic [ADDR_W-1:0] aligned;
  logic [ADDR_W-1:0] incr_addr;
  logic [ADDR_W-1:0] wrap_mask;
  logic [ADDR_W-1:0] next_addr;

  // next beat address by the axi burst rules
  always_comb begin
    size_bytes = ADDR_W'(1'b1) << size_q;
    aligned = addr_q & ~(size_bytes - 1'b1);
    incr_addr = aligned + size_bytes;
    wrap_mask = ((ADDR_W'(len_q) + 1'b1) << size_q) - 1'b1;
    case (burst_q)
      BURST_FIXED: next_addr = addr_q;
      BURST_WRAP: next_addr = (addr_q & ~wrap_mask) | (incr_addr & wrap_mask);
      default: next_addr = incr_addr;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      busy <= 1'b0;
      first_q <= 1'b0;
      left_q <= '0;
    end else if (start) begin
      busy <= 1'b1;
      first_q <= 1'b1;
      left_q <= start_burst.len;
    end else if (step && busy) begin
      busy <= left_q != '0;
      first_q <= 1'b0;
      left_q <= left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      id_q <= start_burst.id;
      len_q <= start_burst.len;
      size_q <= start_burst.size > SIZE_MAX ? SIZE_MAX : start_burst.size;
      burst_q <= start_burst.burst;
      atomic_q <= start_burst.atomic;
      epoch_q <= start_burst.epoch;
      addr_q <= start_burst.addr;
    end else if (step && busy) begin
      addr_q <= next_addr;
    end
  end

  assign beat_addr = addr_q;

  always_comb begin
    beat.first = first_q;
    beat.last = left_q == '0;
    beat.epoch = epoch_q;
    beat.atomic = atomic_q;
    beat.id = id_q;
    beat.saddr = addr_q[ADDR_W-1:SECTOR_LOG2];
  end

endmodule
