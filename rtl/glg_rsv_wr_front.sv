module glg_rsv_wr_front
  import glg_pkg::*;
  import glg_rsv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic frame_parity,

    // write address
    input logic awvalid,
    output logic awready,
    input logic [ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [AWUSER_W-1:0] awuser,

    // address decode
    output logic map_valid,
    output logic [ADDR_W-1:0] map_addr,
    output logic map_epoch,
    input logic map_out_valid,
    input map_t map_out,

    // decoded beats
    output logic head_valid,
    output rsv_sector_t head,
    input logic take,
    output logic busy
);

  typedef struct packed {
    logic valid;
    rsv_beat_t beat;
  } flight_t;

  rsv_burst_t aw_burst;
  rsv_burst_t aw_head;
  logic aw_full;
  logic aw_empty;
  logic [$clog2(AW_DEPTH+1)-1:0] aw_count;
  logic start;
  logic issue;
  logic agu_busy;
  rsv_beat_t agu_beat;
  logic [ADDR_W-1:0] agu_addr;
  flight_t flight[CUBE_MAP_LAT];
  logic [DEC_CNT_W-1:0] q_count;
  logic [DEC_CNT_W-1:0] in_flight;
  rsv_sector_t push_data;
  logic [DEC_CNT_W-1:0] unused_spec_count;

  // address queue, accepted ahead of the data
  assign awready = enable && !aw_full;

  always_comb begin
    aw_burst.id = awid;
    aw_burst.addr = awaddr;
    aw_burst.len = awlen;
    aw_burst.size = awsize;
    aw_burst.burst = awburst;
    aw_burst.atomic = awuser != '0;
    aw_burst.epoch = frame_parity;
  end

  glg_fifo #(
      .WIDTH($bits(rsv_burst_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(awvalid && awready),
      .push_data(aw_burst),
      .full(aw_full),
      .pop(start),
      .pop_data(aw_head),
      .empty(aw_empty),
      .count(aw_count)
  );

  // the next burst loads as the last beat leaves, so sweep bursts follow without a gap
  assign start = !aw_empty && (!agu_busy || (issue && agu_beat.last));

  glg_rsv_agu u_agu (
      .clk(clk),
      .rst_n(rst_n),
      .abort(1'b0),
      .start(start),
      .start_burst(aw_head),
      .step(issue),
      .busy(agu_busy),
      .beat(agu_beat),
      .beat_addr(agu_addr)
  );

  // decode credit
  always_comb begin
    in_flight = '0;
    for (int i = 0; i < CUBE_MAP_LAT; i++) begin
      in_flight = in_flight + DEC_CNT_W'(flight[i].valid);
    end
  end

  assign issue = agu_busy && (q_count + in_flight) < DEC_CNT_W'($unsigned(DEC_DEPTH));
  assign map_valid = issue;
  assign map_addr = agu_addr;
  assign map_epoch = agu_beat.epoch;

  // beats travelling beside the cube map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CUBE_MAP_LAT; i++) begin
        flight[i].valid <= 1'b0;
      end
    end else begin
      flight[0].valid <= issue;
      for (int i = 1; i < CUBE_MAP_LAT; i++) begin
        flight[i].valid <= flight[i-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    flight[0].beat <= agu_beat;
    for (int i = 1; i < CUBE_MAP_LAT; i++) begin
      flight[i].beat <= flight[i-1].beat;
    end
  end

  always_comb begin
    push_data.beat = flight[CUBE_MAP_LAT-1].beat;
    push_data.decerr = map_out.decerr;
    push_data.dram = map_out.dram;
    push_data.part = map_out.part;
    push_data.quad = map_out.quad;
    push_data.row = map_out.row;
  end

  glg_rsv_dec_q u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(flight[CUBE_MAP_LAT-1].valid),
      .push_spec(1'b0),
      .push_data(push_data),
      .pop(take),
      .claim(1'b0),
      .claim_keep('0),
      .rollback(1'b0),
      .head_valid(head_valid),
      .head(head),
      .count(q_count),
      .spec_count(unused_spec_count)
  );

  assign busy = !aw_empty || agu_busy || in_flight != '0 || q_count != '0;

  /* verilator lint_off UNUSEDSIGNAL */
  // dsec and the slice are only used by the best-effort engine, and the count by the checker
  logic unused_map;
  assign unused_map = map_out_valid ^ (|map_out.dsec) ^ (|map_out.slice) ^ map_out.comp ^ map_out.half ^
      map_out.elem8 ^ (|aw_count) ^ (|unused_spec_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
