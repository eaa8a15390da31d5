module glg_dram_sched
  import glg_pkg::*;
#(
    parameter int CHAN = 0
) (
    input logic clk,
    input logic rst_n,
    glg_cfg_if.unit cfg,
    glg_dreq_if.sched req,
    glg_dram_if.ctrl phy,

    // ports held at the crossbar for their share of the read queue
    output logic [NUM_PORTS-1:0] rd_hold
);

  localparam int ENTRIES = 32;
  localparam int IDX_W = $clog2(ENTRIES);
  localparam int FWD_DEPTH = 8;
  localparam int RD_SHARE = 8;
  localparam int RD_SHARE_FROM = ENTRIES - 4;

  localparam int ROW_LSB = DRAM_COL_W + DRAM_BANK_W;

  typedef logic [DRAM_BANKS-1:0] bank_vec_t;

  // bank hash: every row bit is folded into the bank, and the low tile bits
  // pick the bank group, so consecutive tiles of a stream rotate over groups
  function automatic logic [DRAM_BANK_W-1:0] bank_of(logic [DSEC_W-1:0] sector);
    logic [DRAM_BANK_W-1:0] hash;
    hash = sector[DRAM_COL_W+:DRAM_BANK_W];
    for (int b = ROW_LSB; b < DSEC_W; b++) hash[(b-ROW_LSB)%DRAM_BANK_W] ^= sector[b];
    return {hash[1:0], hash[3:2]};
  endfunction

  // configuration, frozen while the channel is enabled
  dram_timing_t timing;
  logic enable;
  logic [9:0] wr_to_pre;
  logic [9:0] wr_to_rd_s;
  logic [9:0] wr_to_rd_l;
  logic [9:0] row_hold;
  logic [9:0] settle;
  logic [1:0] settle_loaded;

  // Settle trails enable by two stages and is zero out of reset, so the start-up wait is
  // held off until settle_loaded shows that it holds the value of the current set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      timing <= '0;
      wr_to_pre <= '0;
      wr_to_rd_s <= '0;
      wr_to_rd_l <= '0;
      row_hold <= '0;
      settle <= '0;
      settle_loaded <= '0;
    end else begin
      enable <= cfg.dram_enable[CHAN];
      timing <= cfg.dram_timing[CHAN];
      wr_to_pre <= 10'(timing.wl) + 10'(timing.t_wr) + 10'd1;
      wr_to_rd_s <= 10'(timing.wl) + 10'(timing.t_wtr_s) + 10'd1;
      wr_to_rd_l <= 10'(timing.wl) + 10'(timing.t_wtr_l) + 10'd1;
      row_hold <= (timing.t_rfcpb > 10'(timing.t_ras)) ? timing.t_rfcpb : 10'(timing.t_ras);
      settle <= (wr_to_pre > row_hold) ? wr_to_pre : row_hold;
      settle_loaded <= {settle_loaded[0], enable};
    end
  end

  // bank state
  bank_vec_t open;
  logic [DRAM_BANKS-1:0][DRAM_ROW_W-1:0] open_row;
  bank_vec_t act_ok;
  bank_vec_t pre_ok;
  bank_vec_t rcd_ok;
  logic [3:0] rrd_ok;
  logic faw_ok;
  logic [3:0] ccd_ok;
  logic [3:0] rd_ok;
  logic wr_ok;
  bank_vec_t open_next;
  bank_vec_t act_ok_next;
  bank_vec_t pre_ok_next;
  bank_vec_t rcd_ok_next;
  logic [3:0] rrd_ok_next;
  logic faw_ok_next;
  logic [3:0] ccd_ok_next;
  logic [3:0] rd_ok_next;
  logic wr_ok_next;

  logic row_issue;
  dram_row_t row_cmd;
  logic col_issue;
  dram_col_t col_cmd;

  glg_dram_bank u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .wr_to_pre(wr_to_pre),
      .wr_to_rd_s(wr_to_rd_s),
      .wr_to_rd_l(wr_to_rd_l),
      .row_issue(row_issue),
      .row_cmd(row_cmd),
      .col_issue(col_issue),
      .col_cmd(col_cmd),
      .open(open),
      .open_row(open_row),
      .act_ok(act_ok),
      .pre_ok(pre_ok),
      .rcd_ok(rcd_ok),
      .rrd_ok(rrd_ok),
      .faw_ok(faw_ok),
      .ccd_ok(ccd_ok),
      .rd_ok(rd_ok),
      .wr_ok(wr_ok),
      .open_next(open_next),
      .act_ok_next(act_ok_next),
      .pre_ok_next(pre_ok_next),
      .rcd_ok_next(rcd_ok_next),
      .rrd_ok_next(rrd_ok_next),
      .faw_ok_next(faw_ok_next),
      .ccd_ok_next(ccd_ok_next),
      .rd_ok_next(rd_ok_next),
      .wr_ok_next(wr_ok_next)
  );

  // refresh rotation and start-up
  logic init_pre;
  logic [DRAM_BANK_W-1:0] init_bank;
  logic running;
  logic [DRAM_BANK_W-1:0] ref_bank;
  logic ref_due;
  logic ref_force;
  logic ref_issue;
  logic running_next;
  logic [DRAM_BANK_W-1:0] ref_bank_next;
  logic ref_force_next;

  glg_dram_refresh u_refresh (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .enable(enable),
      .settle(settle),
      .settle_valid(settle_loaded[1]),
      .ref_issue(ref_issue),
      .init_pre(init_pre),
      .init_bank(init_bank),
      .running(running),
      .ref_bank(ref_bank),
      .ref_due(ref_due),
      .ref_force(ref_force),
      .running_next(running_next),
      .ref_bank_next(ref_bank_next),
      .ref_force_next(ref_force_next)
  );

  // input register
  logic in_valid;
  dreq_t in_req;
  logic [PORT_W-1:0] in_port;
  logic accept;
  logic in_read;
  logic in_write;

  // queues
  logic [IDX_W-1:0] rq_free_idx;
  logic [IDX_W:0] rq_used;
  logic rq_alloc;
  logic [ENTRIES-1:0] rq_match;
  logic [IDX_W-1:0] rq_youngest;
  logic [ENTRIES-1:0] rq_queued;
  logic rq_issue;
  logic rq_release;
  logic [IDX_W-1:0] rq_release_idx;
  logic rq_col_valid;
  logic [IDX_W-1:0] rq_col_idx;
  logic [DRAM_BANK_W-1:0] rq_col_bank;
  logic [DRAM_COL_W-1:0] rq_col_col;
  logic [DRAM_TAG_W-1:0] rq_col_tag;
  logic rq_act_valid;
  logic [DRAM_BANK_W-1:0] rq_act_bank;
  logic [DRAM_ROW_W-1:0] rq_act_row;
  logic rq_pre_valid;
  logic [DRAM_BANK_W-1:0] rq_pre_bank;
  bank_vec_t rq_hit_any;
  bank_vec_t rq_hit_two;
  bank_vec_t rq_demand;
  logic rq_any_ready;
  logic [IDX_W:0] rq_queued_count;

  logic [IDX_W-1:0] wq_free_idx;
  logic [IDX_W:0] wq_used;
  logic wq_alloc;
  logic [ENTRIES-1:0] wq_match;
  logic [IDX_W-1:0] wq_youngest;
  logic wq_youngest_full;
  logic [HALVES-1:0] wq_youngest_poison;
  logic [ENTRIES-1:0] wq_promote;
  logic [ENTRIES-1:0] wq_queued;
  logic wq_issue;
  logic wq_release;
  logic [IDX_W-1:0] wq_release_idx;
  logic wq_col_valid;
  logic [IDX_W-1:0] wq_col_idx;
  logic [DRAM_BANK_W-1:0] wq_col_bank;
  logic [DRAM_COL_W-1:0] wq_col_col;
  logic rq_any_promoted_unused;
  logic rq_youngest_full_unused;
  logic [HALVES-1:0] rq_youngest_poison_unused;
  logic [DRAM_TAG_W-1:0] wq_col_tag_unused;
  logic wq_act_valid;
  logic [DRAM_BANK_W-1:0] wq_act_bank;
  logic [DRAM_ROW_W-1:0] wq_act_row;
  logic wq_pre_valid;
  logic [DRAM_BANK_W-1:0] wq_pre_bank;
  bank_vec_t wq_hit_any;
  bank_vec_t wq_hit_two;
  bank_vec_t wq_demand;
  logic wq_any_ready;
  logic wq_any_promoted;
  logic [IDX_W:0] wq_queued_count;

  // forwarded reads and read tags in flight
  logic fwd_hit;
  logic [$clog2(FWD_DEPTH+1)-1:0] fwd_count;
  logic tag_full;
  logic tag_full_next;

  // accept while both queues and the forward buffer have room for
  // everything already in the input register
  always_comb begin
    req.req_ready = enable
        && (rq_used + (IDX_W + 1)'(in_valid)) < (IDX_W + 1)'(ENTRIES)
        && (wq_used + (IDX_W + 1)'(in_valid)) < (IDX_W + 1)'(ENTRIES)
        && fwd_count <= ($clog2(FWD_DEPTH + 1))'(FWD_DEPTH - 3);
  end
  assign accept = req.req_valid && req.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_req  <= req.req;
      in_port <= req.req_port;
    end
  end

  assign in_read = in_valid && !in_req.write;
  assign in_write = in_valid && in_req.write;

  // a read of a sector with a queued full write is answered from it, and a
  // partial write is promoted while the read waits for it
  assign fwd_hit = in_read && (|wq_match) && wq_youngest_full;
  assign rq_alloc = in_read && !fwd_hit;
  assign wq_alloc = in_write;
  assign wq_promote = rq_alloc ? wq_match : '0;

  // mode
  logic drain;
  logic write_mode;

  // the watermarks are read only while enabled, once the timing set is loaded
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain <= 1'b0;
    end else if (enable) begin
      if (wq_queued_count >= (IDX_W + 1)'(timing.wr_high)) begin
        drain <= 1'b1;
      end else if (wq_queued_count <= (IDX_W + 1)'(timing.wr_low)) begin
        drain <= 1'b0;
      end
    end
  end

  assign write_mode = (drain && wq_any_ready) || wq_any_promoted || (!rq_any_ready && wq_any_ready);

  // Bank masks, registered from the bank, refresh and tag state of the next cycle, so that
  // the queues see flops. Each is exactly the mask of the current state, and each queue
  // holds the columns of its own forced precharge.
  bank_vec_t recent_act;
  bank_vec_t recent_act_next;
  bank_vec_t ref_hold_next;
  bank_vec_t group_act_ok_next;
  bank_vec_t bank_col_ok;
  bank_vec_t bank_act_ok;
  bank_vec_t bank_pre_ok;
  logic [3:0] rd_group_ok;
  logic [3:0] wr_group_ok;

  always_comb begin
    recent_act_next = (row_issue && row_cmd.cmd == ROW_ACT) ? bank_vec_t'(1) << row_cmd.bank : '0;
    ref_hold_next   = ref_force_next ? bank_vec_t'(1) << ref_bank_next : '0;
    for (int b = 0; b < DRAM_BANKS; b++) group_act_ok_next[b] = rrd_ok_next[b/4] && faw_ok_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_col_ok <= '1;
      bank_act_ok <= '0;
      bank_pre_ok <= '0;
      rd_group_ok <= '1;
      wr_group_ok <= '1;
    end else begin
      bank_col_ok <= rcd_ok_next & ~ref_hold_next;
      bank_act_ok <= act_ok_next & group_act_ok_next & ~ref_hold_next & {DRAM_BANKS{running_next}};
      bank_pre_ok <= pre_ok_next & open_next & ~recent_act_next & ~ref_hold_next;
      rd_group_ok <= ccd_ok_next & rd_ok_next & {4{!tag_full_next}};
      wr_group_ok <= ccd_ok_next & {4{wr_ok_next}};
    end
  end

  glg_dram_queue #(
      .WRITE(1'b0)
  ) u_read_queue (
      .clk(clk),
      .rst_n(rst_n),
      .age_cap(timing.age_cap),
      .free_idx(rq_free_idx),
      .used(rq_used),
      .alloc(rq_alloc),
      .alloc_dsec(in_req.dsec),
      .alloc_bank(bank_of(in_req.dsec)),
      .alloc_tag(in_req.tag),
      .alloc_blocked(|wq_match),
      .alloc_block_idx(wq_youngest),
      .alloc_mask('0),
      .alloc_poison('0),
      .cam_dsec(in_req.dsec),
      .cam_match(rq_match),
      .cam_youngest(rq_youngest),
      .cam_youngest_full(rq_youngest_full_unused),
      .cam_youngest_poison(rq_youngest_poison_unused),
      .promote('0),
      .other_queued(wq_queued),
      .queued(rq_queued),
      .issue(rq_issue),
      .issue_idx(rq_col_idx),
      .release_en(rq_release),
      .release_idx(rq_release_idx),
      .open(open),
      .open_row(open_row),
      .bank_col_ok(bank_col_ok),
      .group_col_ok(rd_group_ok),
      .bank_act_ok(bank_act_ok),
      .bank_pre_ok(bank_pre_ok),
      .col_valid(rq_col_valid),
      .col_idx(rq_col_idx),
      .col_bank(rq_col_bank),
      .col_col(rq_col_col),
      .col_tag(rq_col_tag),
      .act_valid(rq_act_valid),
      .act_bank(rq_act_bank),
      .act_row(rq_act_row),
      .pre_valid(rq_pre_valid),
      .pre_bank(rq_pre_bank),
      .bank_hit_any(rq_hit_any),
      .bank_hit_two(rq_hit_two),
      .bank_demand(rq_demand),
      .any_ready(rq_any_ready),
      .any_promoted(rq_any_promoted_unused),
      .queued_count(rq_queued_count)
  );

  glg_dram_queue #(
      .WRITE(1'b1)
  ) u_write_queue (
      .clk(clk),
      .rst_n(rst_n),
      .age_cap(timing.age_cap),
      .free_idx(wq_free_idx),
      .used(wq_used),
      .alloc(wq_alloc),
      .alloc_dsec(in_req.dsec),
      .alloc_bank(bank_of(in_req.dsec)),
      .alloc_tag(in_req.tag),
      .alloc_blocked(|rq_match),
      .alloc_block_idx(rq_youngest),
      .alloc_mask(in_req.mask),
      .alloc_poison(in_req.poison),
      .cam_dsec(in_req.dsec),
      .cam_match(wq_match),
      .cam_youngest(wq_youngest),
      .cam_youngest_full(wq_youngest_full),
      .cam_youngest_poison(wq_youngest_poison),
      .promote(wq_promote),
      .other_queued(rq_queued),
      .queued(wq_queued),
      .issue(wq_issue),
      .issue_idx(wq_col_idx),
      .release_en(wq_release),
      .release_idx(wq_release_idx),
      .open(open),
      .open_row(open_row),
      .bank_col_ok(bank_col_ok),
      .group_col_ok(wr_group_ok),
      .bank_act_ok(bank_act_ok),
      .bank_pre_ok(bank_pre_ok),
      .col_valid(wq_col_valid),
      .col_idx(wq_col_idx),
      .col_bank(wq_col_bank),
      .col_col(wq_col_col),
      .col_tag(wq_col_tag_unused),
      .act_valid(wq_act_valid),
      .act_bank(wq_act_bank),
      .act_row(wq_act_row),
      .pre_valid(wq_pre_valid),
      .pre_bank(wq_pre_bank),
      .bank_hit_any(wq_hit_any),
      .bank_hit_two(wq_hit_two),
      .bank_demand(wq_demand),
      .any_ready(wq_any_ready),
      .any_promoted(wq_any_promoted),
      .queued_count(wq_queued_count)
  );

  // Share of the read queue per port. The queue takes reads in arrival order, so the reads
  // of a port that wait on a bank busy at another row could fill it and leave the other
  // ports no row hit to issue. Once RD_SHARE_FROM reads wait, a port with RD_SHARE waiting
  // reads of its own is held at the crossbar until one of them issues. The count is taken
  // afresh each cycle from the queue, so a hold never outlives the reads behind it.
  logic [ENTRIES-1:0][PORT_W-1:0] rq_port;
  logic [NUM_PORTS-1:0][IDX_W:0] rq_port_count;

  always_ff @(posedge clk) begin
    if (rq_alloc) rq_port[rq_free_idx] <= in_port;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rq_port_count[p] = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        rq_port_count[p] += (IDX_W + 1)'(rq_queued[i] && rq_port[i] == PORT_W'(p));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_hold <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rd_hold[p] <= rq_queued_count >= (IDX_W + 1)'(RD_SHARE_FROM)
            && rq_port_count[p] >= (IDX_W + 1)'(RD_SHARE);
      end
    end
  end

  // requests too recent to have a hit bit yet
  logic [2:0] recent_valid;
  logic [2:0][DRAM_BANK_W-1:0] recent_bank;
  logic [2:0][DRAM_ROW_W-1:0] recent_row;
  logic fresh_valid;
  logic [DRAM_BANK_W-1:0] fresh_bank;
  logic [DRAM_ROW_W-1:0] fresh_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_valid <= 1'b0;
    end else begin
      fresh_valid <= in_valid && !fwd_hit;
    end
  end

  always_ff @(posedge clk) begin
    fresh_bank <= bank_of(in_req.dsec);
    fresh_row  <= in_req.dsec[DSEC_W-1:ROW_LSB];
  end

  always_comb begin
    recent_valid = {fresh_valid, in_valid, accept};
    recent_bank  = {fresh_bank, bank_of(in_req.dsec), bank_of(req.req.dsec)};
    recent_row   = {fresh_row, in_req.dsec[DSEC_W-1:ROW_LSB], req.req.dsec[DSEC_W-1:ROW_LSB]};
  end

  // row reuse per bank, ahead of the column choice
  bank_vec_t recent_hit;
  bank_vec_t rd_keep;
  bank_vec_t wr_keep;

  always_comb begin
    for (int b = 0; b < DRAM_BANKS; b++) begin
      recent_hit[b] = 1'b0;
      for (int k = 0; k < 3; k++) begin
        if (recent_valid[k] && recent_bank[k] == DRAM_BANK_W'(b) && recent_row[k] == open_row[b]) begin
          recent_hit[b] = 1'b1;
        end
      end
    end
    rd_keep = recent_hit | rq_hit_two | wq_hit_any;
    wr_keep = recent_hit | wq_hit_two | rq_hit_any;
  end

  // column command: one queue per cycle, chosen by the mode
  logic col_pick;
  logic [DRAM_BANK_W-1:0] col_bank;
  logic keep_open;

  always_comb begin
    col_pick = enable && (write_mode ? wq_col_valid : rq_col_valid);
    col_bank = write_mode ? wq_col_bank : rq_col_bank;

    // keep the row open only for another queued hit to it
    keep_open = write_mode ? wr_keep[wq_col_bank] : rd_keep[rq_col_bank];

    col_issue = col_pick;
    col_cmd.write = write_mode;
    col_cmd.auto_pre = !keep_open;
    col_cmd.bank = col_bank;
    col_cmd.col = write_mode ? wq_col_col : rq_col_col;
  end

  assign rq_issue = col_issue && !write_mode;
  assign wq_issue = col_issue && write_mode;

  // row command: start-up precharge, refresh, then the queue in mode
  logic ref_ready;
  logic ref_needs_pre;
  logic [1:0] ref_group;

  always_comb begin
    ref_group = ref_bank[3:2];
    ref_ready = act_ok[ref_bank] && rrd_ok[ref_group] && faw_ok;
    ref_needs_pre = ref_force && open[ref_bank] && pre_ok[ref_bank] && !recent_act[ref_bank];

    row_issue = 1'b0;
    row_cmd = '0;
    if (!enable) begin
      row_issue = 1'b0;
    end else if (init_pre) begin
      row_issue = 1'b1;
      row_cmd.cmd = ROW_PRE;
      row_cmd.bank = init_bank;
    end else if (ref_needs_pre) begin
      row_issue = 1'b1;
      row_cmd.cmd = ROW_PRE;
      row_cmd.bank = ref_bank;
    end else if (ref_due && ref_ready && (ref_force || !(rq_demand[ref_bank] || wq_demand[ref_bank]))) begin
      row_issue = 1'b1;
      row_cmd.cmd = ROW_REF;
      row_cmd.bank = ref_bank;
    end else if (write_mode ? wq_act_valid : rq_act_valid) begin
      row_issue = 1'b1;
      row_cmd.cmd = ROW_ACT;
      row_cmd.bank = write_mode ? wq_act_bank : rq_act_bank;
      row_cmd.row = write_mode ? wq_act_row : rq_act_row;
    end else if (write_mode ? wq_pre_valid : rq_pre_valid) begin
      row_issue = 1'b1;
      row_cmd.cmd = ROW_PRE;
      row_cmd.bank = write_mode ? wq_pre_bank : rq_pre_bank;
    end
  end

  assign ref_issue = row_issue && row_cmd.cmd == ROW_REF;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_act <= '0;
      rq_release <= 1'b0;
    end else begin
      recent_act <= recent_act_next;
      rq_release <= rq_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (rq_issue) rq_release_idx <= rq_col_idx;
  end

  // Command pins. The fields are zeroed while their valid is low, because
  // the queue picks behind them come from entries that are not reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phy.row_valid <= 1'b0;
      phy.row <= '0;
      phy.col_valid <= 1'b0;
      phy.col <= '0;
    end else begin
      phy.row_valid <= row_issue;
      phy.row <= row_issue ? row_cmd : '0;
      phy.col_valid <= col_issue;
      phy.col <= col_issue ? col_cmd : '0;
    end
  end

  // write data
  glg_dram_write_data u_write_data (
      .clk(clk),
      .rst_n(rst_n),
      .wl(timing.wl),
      .alloc(wq_alloc),
      .alloc_idx(wq_free_idx),
      .alloc_data(in_req.data),
      .alloc_mask(in_req.mask),
      .alloc_poison(in_req.poison),
      .issue(wq_issue),
      .issue_idx(wq_col_idx),
      .release_en(wq_release),
      .release_idx(wq_release_idx),
      .wdata_valid(phy.wdata_valid),
      .wdata(phy.wdata),
      .wmask(phy.wmask),
      .wpoison(phy.wpoison)
  );

  // responses
  glg_dram_response u_response (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(wq_alloc),
      .alloc_idx(wq_free_idx),
      .alloc_data(in_req.data),
      .fwd_hit(fwd_hit),
      .fwd_idx(wq_youngest),
      .fwd_tag(in_req.tag),
      .fwd_poison(wq_youngest_poison),
      .fwd_count(fwd_count),
      .rd_issue(rq_issue),
      .rd_tag(rq_col_tag),
      .tag_full(tag_full),
      .tag_full_next(tag_full_next),
      .rdata_valid(phy.rdata_valid),
      .rdata(phy.rdata),
      .rerr(phy.rerr),
      .rsp_valid(req.rsp_valid),
      .rsp(req.rsp)
  );

endmodule
