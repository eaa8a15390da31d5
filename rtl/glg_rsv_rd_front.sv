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

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [DEC_CNT_W-1:0] DEC_FULL = DEC_CNT_W'($unsigned(DEC_DEPTH));

  logic pend_active;
  logic pend_epoch;
  logic pend_open;
  logic cur_active;
  logic flush;
  logic commit;
  logic start;
  logic issue;
  logic burst_done;
  logic agu_start;
  logic agu_abort;
  logic agu_busy;
  logic agu_guess;
  rsv_beat_t agu_beat;
  logic [ADDR_W-1:0] agu_addr;
  rsv_burst_t ar_burst;
  rsv_burst_t guess_burst;
  rsv_burst_t load_burst;
  logic [CUBE_MAP_LAT-1:0] flight_valid;
  logic [CUBE_MAP_LAT-1:0] flight_pend;
  logic [CUBE_MAP_LAT-1:0] flight_guess;
  rsv_beat_t flight_beat[CUBE_MAP_LAT];
  logic push;
  logic [DEC_CNT_W-1:0] q_count;
  logic [DEC_CNT_W-1:0] in_flight;
  rsv_sector_t push_data;
  logic q_head_guess;
  rsv_sector_t q_head;

  logic chain;
  logic chain_epoch;
  logic chain_set;
  logic [SADDR_W-1:0] chain_base;
  logic [SADDR_W-1:0] guess_next;
  logic [SADDR_W-1:0] guess_saddr;
  logic ar_hit;
  logic guess_stop;
  logic guess_flush;
  logic guess_start;
  logic guess_open;
  logic guess_take;

  // a decoded but unaccepted burst is dropped when its ar leaves or the modes flip
  assign flush = pend_active && (!arvalid || !enable || frame_parity != pend_epoch);
  // a pending burst opens without arvalid, a guess only for the ar that matches it
  assign pend_open = pend_active && enable && frame_parity == pend_epoch;
  assign commit = take && q_head.beat.first && !q_head_guess;
  assign burst_done = issue && agu_beat.last;
  // the next burst loads as the last beat leaves, so sweep bursts follow without a gap
  assign start = enable && arvalid && !pend_active && !(chain && ar_hit) &&
      (!agu_busy || agu_guess || burst_done);

  // The sectors after a burst are decoded ahead as single-beat guesses, because the next AR is
  // only seen after the handshake of the current one. A single-beat AR at the oldest guess can
  // then be taken in its first valid cycle, and any other AR drops the guesses.
  assign ar_hit = arlen == '0 && araddr[ADDR_W-1:SECTOR_LOG2] == chain_base;
  assign guess_stop = flush || !enable || frame_parity != chain_epoch ||
      (arvalid && !pend_active && !ar_hit);
  assign guess_flush = chain && guess_stop;
  assign chain_set = burst_done && !agu_guess && !start && enable && !flush;
  assign guess_start = ((chain && !guess_stop) || chain_set) && (!agu_busy || burst_done) && !start;
  // this puts ARADDR, ARLEN and ARVALID on the ARREADY path, one compare against a register deep
  assign guess_open = chain && enable && arvalid && ar_hit && frame_parity == chain_epoch;
  assign guess_take = take && q_head_guess;
  assign guess_saddr = burst_done ? agu_beat.saddr + 1'b1 : guess_next;

  always_comb begin
    ar_burst.id = arid;
    ar_burst.addr = araddr;
    ar_burst.len = arlen;
    ar_burst.size = arsize;
    ar_burst.burst = arburst;
    ar_burst.atomic = 1'b0;
    ar_burst.epoch = frame_parity;

    guess_burst.id = '0;
    guess_burst.addr = {guess_saddr, SECTOR_LOG2'(0)};
    guess_burst.len = '0;
    guess_burst.size = 3'(SECTOR_LOG2);
    guess_burst.burst = BURST_INCR;
    guess_burst.atomic = 1'b0;
    guess_burst.epoch = frame_parity;

    load_burst = start ? ar_burst : guess_burst;
  end

  assign agu_start = start || guess_start;
  assign agu_abort = !agu_start && (flush || (guess_flush && agu_guess));

  glg_rsv_agu u_agu (
      .clk(clk),
      .rst_n(rst_n),
      .abort(agu_abort),
      .start(agu_start),
      .start_burst(load_burst),
      .step(issue),
      .busy(agu_busy),
      .beat(agu_beat),
      .beat_addr(agu_addr)
  );

  // decode credit
  always_comb begin
    in_flight = '0;
    for (int i = 0; i < CUBE_MAP_LAT; i++) begin
      in_flight = in_flight + DEC_CNT_W'(flight_valid[i]);
    end
  end

  assign issue = agu_busy && !flush && !(guess_flush && agu_guess) && (q_count + in_flight) < DEC_FULL;
  assign map_valid = issue;
  assign map_addr = agu_addr;
  assign map_epoch = agu_beat.epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_active <= 1'b0;
      pend_epoch  <= 1'b0;
      cur_active  <= 1'b0;
      agu_guess   <= 1'b0;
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

      if (agu_start) begin
        agu_guess <= guess_start;
      end
    end
  end

  // guessed sectors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain <= 1'b0;
      chain_epoch <= 1'b0;
      chain_base <= '0;
      guess_next <= '0;
    end else begin
      if (guess_flush) begin
        chain <= 1'b0;
      end else if (chain_set) begin
        chain <= 1'b1;
        chain_epoch <= frame_parity;
        chain_base <= guess_saddr;
      end else if (guess_take) begin
        chain_base <= chain_base + 1'b1;
      end

      if (burst_done) begin
        guess_next <= guess_saddr;
      end
    end
  end

  // beats travelling beside the cube map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
      flight_pend  <= '0;
      flight_guess <= '0;
    end else begin
      flight_valid[0] <= issue;
      flight_pend[0]  <= pend_active && !commit && !agu_guess;
      flight_guess[0] <= agu_guess;
      for (int i = 1; i < CUBE_MAP_LAT; i++) begin
        flight_valid[i] <= flight_valid[i-1] && !(flush && flight_pend[i-1]) &&
            !(guess_flush && flight_guess[i-1]);
        flight_pend[i] <= flight_pend[i-1] && !commit;
        flight_guess[i] <= flight_guess[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    flight_beat[0] <= agu_beat;
    for (int i = 1; i < CUBE_MAP_LAT; i++) begin
      flight_beat[i] <= flight_beat[i-1];
    end
  end

  assign push = flight_valid[CUBE_MAP_LAT-1] && !(flush && flight_pend[CUBE_MAP_LAT-1]) &&
      !(guess_flush && flight_guess[CUBE_MAP_LAT-1]);

  always_comb begin
    push_data.beat = flight_beat[CUBE_MAP_LAT-1];
    push_data.decerr = map_out.decerr;
    push_data.dram = map_out.dram;
    push_data.part = map_out.part;
    push_data.quad = map_out.quad;
    push_data.row = map_out.row;
  end

  glg_rsv_dec_q u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_pend(flight_pend[CUBE_MAP_LAT-1] && !commit),
      .push_guess(flight_guess[CUBE_MAP_LAT-1]),
      .push_data(push_data),
      .pop(take),
      .commit(commit),
      .rollback(flush),
      .guess_rollback(guess_flush),
      .head_valid(head_valid),
      .head_guess(q_head_guess),
      .head(q_head),
      .count(q_count)
  );

  // a guess takes the id of the ar that matches it
  always_comb begin
    head = q_head;
    if (q_head_guess) begin
      head.beat.id = arid;
    end
  end

  assign head_open = q_head_guess ? guess_open : pend_open;

  // an accepted burst still has sectors to book
  assign busy = cur_active;

  /* verilator lint_off UNUSEDSIGNAL */
  // dsec is only used by the best-effort engine
  logic unused_map;
  assign unused_map = map_out_valid ^ (|map_out.dsec);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
