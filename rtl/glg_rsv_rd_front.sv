module glg_rsv_rd_front
  import glg_pkg::*;
  import glg_rsv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic frame_parity,
    input logic ret_busy,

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
    input logic head_can,
    output logic arready,
    input logic take,
    output logic busy
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_SECTOR = 3'(SECTOR_LOG2);
  localparam int BEAT_W = 8;
  localparam int LEN_W = BEAT_W + 1;
  localparam logic [DEC_CNT_W-1:0] DEC_FULL = DEC_CNT_W'($unsigned(DEC_DEPTH));

  // The decoded sectors form one stream in address-handshake order: the committed sectors of
  // accepted bursts, then the uncommitted ones, which are either the waiting AR's own beats
  // (pending) or the run of sectors after the last committed one. A handshake commits the
  // next AxLEN + 1 sectors of the stream, whichever way they were decoded.
  logic parity_q;
  logic flip;
  logic ar_stream;
  logic ar_match;
  logic ar_cont;
  logic cont_q;
  logic head_ready;
  logic want_pend;
  logic pend_flush;
  logic kill;
  logic flush;
  logic rewind;
  logic gen_free;
  logic start_pend;
  logic boundary;
  logic hs;

  logic [BEAT_W-1:0] cur_left;
  logic [ID_W-1:0] cur_id;
  logic commit_epoch;
  logic [BEAT_W-1:0] gen_commit;
  logic pend_active;
  logic pend_done;
  logic [SADDR_W-1:0] pend_end;
  logic chain_valid;
  logic [SADDR_W-1:0] chain_base;
  logic run_on;
  logic [SADDR_W-1:0] run_saddr;

  logic agu_busy;
  logic agu_abort;
  rsv_beat_t agu_beat;
  logic [ADDR_W-1:0] agu_addr;
  rsv_burst_t ar_burst;
  logic agu_last_issue;

  logic credit;
  logic gen_valid;
  logic issue;
  logic tag_commit;
  logic [SADDR_W-1:0] issue_saddr;
  logic issue_epoch;
  logic [DEC_CNT_W-1:0] in_flight;
  logic [DEC_CNT_W-1:0] pos[CUBE_MAP_LAT];
  logic [DEC_CNT_W-1:0] issue_pos;
  logic [CUBE_MAP_LAT-1:0] claim_stage;
  logic claim_issue;
  logic [LEN_W-1:0] ar_count;
  logic [LEN_W-1:0] issued;
  logic [BEAT_W-1:0] gen_left;
  logic [DEC_CNT_W-1:0] claim_keep;

  logic [CUBE_MAP_LAT-1:0] flight_valid;
  logic [CUBE_MAP_LAT-1:0] flight_spec;
  logic [SADDR_W-1:0] flight_saddr[CUBE_MAP_LAT];
  logic [CUBE_MAP_LAT-1:0] flight_epoch;
  logic push;
  logic push_spec;
  rsv_sector_t push_data;
  logic [DEC_CNT_W-1:0] q_count;
  logic [DEC_CNT_W-1:0] q_spec;
  rsv_sector_t q_head;

  // continuing ar: one sector per beat, starting at the sector after the last committed one
  assign ar_stream = arlen == '0 || (arburst == BURST_INCR && arsize >= SIZE_SECTOR);
  assign ar_match  = araddr[ADDR_W-1:SECTOR_LOG2] == chain_base;
  assign ar_cont   = chain_valid && ar_stream && ar_match;

  // The test is registered so that ARREADY sees no AR input, and a continuing AR is taken from its
  // second valid cycle. The AR is held stable until its handshake, and the chain base only moves at
  // a handshake, so the registered result still holds. A chain that only becomes valid is not
  // seen until the cycle after.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cont_q <= 1'b0;
    end else begin
      cont_q <= enable && arvalid && ar_cont && !hs;
    end
  end

  // uncommitted sectors are dropped when the modes flip, the pending ar leaves, another ar needs
  // its own decode, or the port leaves the reserved class
  assign flip = frame_parity != parity_q;
  assign pend_flush = pend_active && (flip || !arvalid || !enable);
  assign want_pend = enable && arvalid && !ar_cont && (!pend_active || flip);
  assign kill = !enable && cur_left == '0 && !ret_busy;
  assign flush = flip || pend_flush || want_pend || kill;

  // the generator reaches the uncommitted part once every committed sector is issued
  assign gen_free = gen_commit == '0 || (gen_commit == BEAT_W'(1) && issue);
  assign start_pend = want_pend && gen_free;
  assign rewind = flush && gen_commit == '0;

  assign boundary = cur_left == '0;
  assign hs = take && boundary;

  // issue, one sector a cycle within the decode credit
  always_comb begin
    in_flight = '0;
    for (int i = 0; i < CUBE_MAP_LAT; i++) begin
      in_flight = in_flight + DEC_CNT_W'(flight_valid[i]);
    end
  end

  assign credit = (q_count + in_flight) < DEC_FULL;
  assign gen_valid = (agu_busy || run_on) && credit;
  assign issue = gen_valid && (gen_commit != '0 || !flush);
  assign agu_last_issue = issue && agu_busy && agu_beat.last;
  assign issue_saddr = agu_busy ? agu_beat.saddr : run_saddr;
  assign issue_epoch = agu_busy ? agu_beat.epoch : (gen_commit != '0 ? commit_epoch : frame_parity);

  // The cube map also gets the sector offered in a flush cycle, which the flight line does not
  // take. This keeps the AR fields, which reach flush through want_pend, off map_valid.
  assign map_valid = gen_valid;
  assign map_addr = agu_busy ? agu_addr : {run_saddr, SECTOR_LOG2'(0)};
  assign map_epoch = issue_epoch;

  // stream positions from the head, which a handshake commits up to AxLEN
  always_comb begin
    pos[CUBE_MAP_LAT-1] = q_count;
    for (int i = CUBE_MAP_LAT - 2; i >= 0; i--) begin
      pos[i] = pos[i+1] + DEC_CNT_W'(flight_valid[i+1]);
    end
    issue_pos = pos[0] + DEC_CNT_W'(flight_valid[0]);
    for (int i = 0; i < CUBE_MAP_LAT; i++) begin
      claim_stage[i] = LEN_W'(pos[i]) <= LEN_W'(arlen);
    end
    claim_issue = LEN_W'(issue_pos) <= LEN_W'(arlen);
  end

  assign tag_commit = gen_commit != '0 || (hs && claim_issue);
  assign ar_count = LEN_W'(arlen) + 1'b1;
  assign issued = LEN_W'(issue_pos) + LEN_W'(issue);
  assign gen_left = ar_count > issued ? BEAT_W'(ar_count - issued) : '0;
  assign claim_keep = LEN_W'(q_count) > ar_count ? DEC_CNT_W'(LEN_W'(q_count) - ar_count) : '0;

  // address generator for the pending ar
  always_comb begin
    ar_burst.id = arid;
    ar_burst.addr = araddr;
    ar_burst.len = arlen;
    ar_burst.size = arsize;
    ar_burst.burst = arburst;
    ar_burst.atomic = 1'b0;
    ar_burst.epoch = frame_parity;
  end

  assign agu_abort = rewind && !start_pend;

  glg_rsv_agu u_agu (
      .clk(clk),
      .rst_n(rst_n),
      .abort(agu_abort),
      .start(start_pend),
      .start_burst(ar_burst),
      .step(issue && agu_busy),
      .busy(agu_busy),
      .beat(agu_beat),
      .beat_addr(agu_addr)
  );

  // committed sectors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_q <= frame_parity;
      cur_left <= '0;
      cur_id <= '0;
      commit_epoch <= 1'b0;
      gen_commit <= '0;
    end else begin
      parity_q <= frame_parity;
      if (hs) begin
        cur_left <= arlen;
        cur_id <= arid;
        commit_epoch <= frame_parity;
        gen_commit <= gen_left;
      end else begin
        if (take && !boundary) begin
          cur_left <= cur_left - 1'b1;
        end
        if (issue && gen_commit != '0) begin
          gen_commit <= gen_commit - 1'b1;
        end
      end
    end
  end

  // pending ar and the run of sectors after the committed ones
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_active <= 1'b0;
      pend_done <= 1'b0;
      pend_end <= '0;
      chain_valid <= 1'b0;
      chain_base <= '0;
      run_on <= 1'b0;
      run_saddr <= '0;
    end else begin
      if (start_pend) begin
        pend_active <= 1'b1;
        pend_done   <= 1'b0;
      end else begin
        if (hs || pend_flush) begin
          pend_active <= 1'b0;
        end
        if (agu_last_issue && !tag_commit) begin
          pend_done <= 1'b1;
          pend_end  <= agu_beat.saddr + 1'b1;
        end
      end

      if (kill) begin
        chain_valid <= 1'b0;
      end else if (agu_last_issue && tag_commit) begin
        chain_valid <= 1'b1;
        chain_base  <= agu_beat.saddr + 1'b1;
      end else if (hs && ar_stream) begin
        chain_valid <= 1'b1;
        chain_base  <= araddr[ADDR_W-1:SECTOR_LOG2] + SADDR_W'(ar_count);
      end else if (hs) begin
        chain_valid <= pend_done;
        chain_base  <= pend_end;
      end

      if (agu_last_issue) begin
        run_on <= 1'b1;
        run_saddr <= agu_beat.saddr + 1'b1;
      end else if (rewind) begin
        run_on <= chain_valid && !kill;
        run_saddr <= chain_base;
      end else if (issue && !agu_busy) begin
        run_saddr <= run_saddr + 1'b1;
      end
    end
  end

  // sectors travelling beside the cube map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
      flight_spec  <= '0;
    end else begin
      flight_valid[0] <= issue;
      flight_spec[0]  <= !tag_commit;
      for (int i = 1; i < CUBE_MAP_LAT; i++) begin
        flight_valid[i] <= flight_valid[i-1] && !(flush && flight_spec[i-1]);
        flight_spec[i]  <= flight_spec[i-1] && !(hs && claim_stage[i-1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    flight_saddr[0] <= issue_saddr;
    flight_epoch[0] <= issue_epoch;
    for (int i = 1; i < CUBE_MAP_LAT; i++) begin
      flight_saddr[i] <= flight_saddr[i-1];
      flight_epoch[i] <= flight_epoch[i-1];
    end
  end

  assign push = flight_valid[CUBE_MAP_LAT-1] && !(flush && flight_spec[CUBE_MAP_LAT-1]);
  assign push_spec = flight_spec[CUBE_MAP_LAT-1] && !(hs && claim_stage[CUBE_MAP_LAT-1]);

  always_comb begin
    push_data = '0;
    push_data.beat.epoch = flight_epoch[CUBE_MAP_LAT-1];
    push_data.beat.saddr = flight_saddr[CUBE_MAP_LAT-1];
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
      .push_spec(push_spec),
      .push_data(push_data),
      .pop(take),
      .claim(hs),
      .claim_keep(claim_keep),
      .rollback(flush),
      .head_valid(head_valid),
      .head(q_head),
      .count(q_count),
      .spec_count(q_spec)
  );

  // burst fields of the head come from the handshake
  always_comb begin
    head = q_head;
    head.beat.first = boundary;
    head.beat.last = boundary ? arlen == '0 : cur_left == BEAT_W'(1);
    head.beat.id = boundary ? arid : cur_id;
  end

  assign head_open = enable && arvalid && !flip && q_head.beat.epoch == frame_parity &&
      (pend_active || cont_q);

  // ARREADY from flops only, without ARVALID, which a waiting AR keeps high
  assign head_ready = head_can && enable && head_valid && boundary && !flip &&
      q_head.beat.epoch == frame_parity;
  assign arready = head_ready && (pend_active || cont_q);

  // an accepted burst still has sectors to book
  assign busy = !boundary;

  /* verilator lint_off UNUSEDSIGNAL */
  // dsec and the slice are only used by the best-effort engine, the tail count by the checker, and the burst
  // fields of a beat come from the handshake
  logic unused_map;
  assign unused_map = map_out_valid ^ (|map_out.dsec) ^ (|map_out.slice) ^ map_out.comp ^ map_out.half ^
      map_out.elem8 ^ (|q_spec) ^ agu_beat.first ^
      agu_beat.atomic ^ (|agu_beat.id);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
