module glg_rsv_rd_front
  import glg_pkg::*;
  import glg_rsv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic frame_parity,

    // waiting read address
    input logic arvalid,
    input logic [ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,

    // address decode
    output logic map_valid,
    output logic [ADDR_W-1:0] map_addr,
    output logic map_epoch,
    input logic map_out_valid,
    input map_t map_out,

    // decoded sectors
    output logic head_valid,
    output rsv_sector_t head,
    output logic head_open,
    input logic take,
    output logic busy
);

  typedef struct packed {
    logic valid;
    logic pend;
    rsv_beat_t beat;
  } flight_t;

  logic pend_active;
  logic pend_epoch;
  logic cur_active;
  logic flush;
  logic commit;
  logic start;
  logic issue;
  logic agu_busy;
  rsv_beat_t agu_beat;
  logic [ADDR_W-1:0] agu_addr;
  rsv_burst_t ar_burst;
  flight_t flight[CUBE_MAP_LAT];
  logic [DEC_CNT_W-1:0] q_count;
  logic [DEC_CNT_W-1:0] in_flight;
  rsv_sector_t push_data;

  // a decoded but unaccepted burst is dropped when its ar leaves or the modes flip
  assign flush = pend_active && (!arvalid || !enable || frame_parity != pend_epoch);
  // kept free of arvalid, so that no ready output depends on it
  assign head_open = pend_active && enable && frame_parity == pend_epoch;
  assign commit = take && head.beat.first;
  // the next burst loads as the last beat leaves, so sweep bursts follow without a gap
  assign start = enable && arvalid && (!agu_busy || (issue && agu_beat.last)) && !pend_active;

  always_comb begin
    ar_burst.id = arid;
    ar_burst.addr = araddr;
    ar_burst.len = arlen;
    ar_burst.size = arsize;
    ar_burst.burst = arburst;
    ar_burst.atomic = 1'b0;
    ar_burst.epoch = frame_parity;
  end

  glg_rsv_agu u_agu (
      .clk(clk),
      .rst_n(rst_n),
      .abort(flush),
      .start(start),
      .start_burst(ar_burst),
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

  assign issue = agu_busy && !flush && (q_count + in_flight) < DEC_CNT_W'($unsigned(DEC_DEPTH));
  assign map_valid = issue;
  assign map_addr = agu_addr;
  assign map_epoch = agu_beat.epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_active <= 1'b0;
      pend_epoch  <= 1'b0;
      cur_active  <= 1'b0;
    end else begin
      if (start) begin
        pend_active <= 1'b1;
        pend_epoch  <= frame_parity;
      end else if (flush || commit) begin
        pend_active <= 1'b0;
      end

      if (take && head.beat.last) begin
        cur_active <= 1'b0;
      end else if (commit) begin
        cur_active <= 1'b1;
      end
    end
  end

  // beats travelling beside the cube map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CUBE_MAP_LAT; i++) begin
        flight[i].valid <= 1'b0;
        flight[i].pend  <= 1'b0;
      end
    end else begin
      flight[0].valid <= issue;
      flight[0].pend  <= pend_active && !commit;
      for (int i = 1; i < CUBE_MAP_LAT; i++) begin
        flight[i].valid <= flight[i-1].valid && !(flush && flight[i-1].pend);
        flight[i].pend  <= flight[i-1].pend && !commit;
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
      .push(flight[CUBE_MAP_LAT-1].valid && !(flush && flight[CUBE_MAP_LAT-1].pend)),
      .push_pend(flight[CUBE_MAP_LAT-1].pend && !commit),
      .push_data(push_data),
      .pop(take),
      .commit(commit),
      .rollback(flush),
      .head_valid(head_valid),
      .head(head),
      .count(q_count)
  );

  // an accepted burst still has sectors to book
  assign busy = cur_active;

  /* verilator lint_off UNUSEDSIGNAL */
  // dsec is only used by the best-effort engine
  logic unused_map;
  assign unused_map = map_out_valid ^ (|map_out.dsec);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
