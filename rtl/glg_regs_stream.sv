module glg_regs_stream
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access, word index within the port window
    input logic [4:2] addr,
    input logic write_en,
    input logic [REG_W-1:0] wdata,
    input logic [REG_STRB_W-1:0] wstrb,
    output logic hit,
    output logic reject,
    output logic [REG_W-1:0] rdata,

    // traffic and reserved events of this port
    input logic chirp_start,
    input logic [BEAT_BYTES_W-1:0] rd_bytes,
    input logic [BEAT_BYTES_W-1:0] wr_bytes,
    input logic rsv_conflict,
    input logic rsv_late,

    // pulses when a stream goes over its quota
    output logic rd_over,
    output logic wr_over
);

  typedef enum logic [2:0] {
    REG_RD_QUOTA = 3'd0,
    REG_WR_QUOTA = 3'd1,
    REG_RD_BYTES = 3'd2,
    REG_WR_BYTES = 3'd3,
    REG_CONFLICT_COUNT = 3'd4,
    REG_LATE_COUNT = 3'd5
  } stream_reg_e;

  localparam int NUM_REGS = 6;
  localparam int COUNT_W = 32;

  function automatic logic [COUNT_W-1:0] add_sat(logic [COUNT_W-1:0] count,
                                                 logic [BEAT_BYTES_W-1:0] inc);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(inc);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  logic [COUNT_W-1:0] rd_quota;
  logic [COUNT_W-1:0] wr_quota;
  logic [COUNT_W-1:0] rd_count;
  logic [COUNT_W-1:0] wr_count;
  logic [COUNT_W-1:0] conflict_count;
  logic [COUNT_W-1:0] late_count;
  logic rd_over_q;
  logic wr_over_q;
  logic rd_above;
  logic wr_above;

  // read mux
  always_comb begin
    unique case (addr)
      REG_RD_QUOTA: rdata = rd_quota;
      REG_WR_QUOTA: rdata = wr_quota;
      REG_RD_BYTES: rdata = rd_count;
      REG_WR_BYTES: rdata = wr_count;
      REG_CONFLICT_COUNT: rdata = conflict_count;
      REG_LATE_COUNT: rdata = late_count;
      default: rdata = '0;
    endcase
  end

  assign hit = addr < 3'(NUM_REGS);
  assign reject = addr == REG_RD_BYTES || addr == REG_WR_BYTES;

  // quotas
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_quota <= '0;
      wr_quota <= '0;
    end else if (write_en) begin
      if (addr == REG_RD_QUOTA) rd_quota <= strobe_merge(rd_quota, wdata, wstrb);
      if (addr == REG_WR_QUOTA) wr_quota <= strobe_merge(wr_quota, wdata, wstrb);
    end
  end

  // byte counters, restarted by chirp start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_count <= '0;
      wr_count <= '0;
    end else if (chirp_start) begin
      rd_count <= COUNT_W'(rd_bytes);
      wr_count <= COUNT_W'(wr_bytes);
    end else begin
      rd_count <= add_sat(rd_count, rd_bytes);
      wr_count <= add_sat(wr_count, wr_bytes);
    end
  end

  // quota crossing
  assign rd_above = rd_quota != '0 && rd_count > rd_quota;
  assign wr_above = wr_quota != '0 && wr_count > wr_quota;
  assign rd_over  = rd_above && !rd_over_q;
  assign wr_over  = wr_above && !wr_over_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_over_q <= 1'b0;
      wr_over_q <= 1'b0;
    end else begin
      rd_over_q <= rd_above && !chirp_start;
      wr_over_q <= wr_above && !chirp_start;
    end
  end

  // reserved cycle counters, cleared by any write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      conflict_count <= '0;
      late_count <= '0;
    end else begin
      if (write_en && addr == REG_CONFLICT_COUNT) conflict_count <= COUNT_W'(rsv_conflict);
      else conflict_count <= add_sat(conflict_count, BEAT_BYTES_W'(rsv_conflict));
      if (write_en && addr == REG_LATE_COUNT) late_count <= COUNT_W'(rsv_late);
      else late_count <= add_sat(late_count, BEAT_BYTES_W'(rsv_late));
    end
  end

endmodule
