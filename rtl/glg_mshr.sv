module glg_mshr
  import glg_pkg::*;
  import glg_cache_pkg::*;
#(
    parameter int SLICE = 0
) (
    input logic clk,
    input logic rst_n,

    // read stage: the line is matched a cycle ahead of its decision
    input logic [LINE_W-1:0] r_line,
    input logic move,

    // compare stage view, with the write stage applied
    input logic c_valid,
    input logic c_walk,
    input logic c_can_alloc,
    input logic [LINE_W-1:0] c_line,
    input logic [SEC_W-1:0] c_sector,
    output logic match,
    output logic [MSHR_W-1:0] match_idx,
    output logic match_busy,
    output logic match_full,
    output logic match_need_fetch,
    output logic match_has_way,
    output logic [LINE_SECTORS-1:0] match_fetch,
    output logic [WAYS-1:0] way_owned,
    output logic free_avail,
    output logic [MSHR_W-1:0] free_idx,

    // write stage commands
    input logic open,
    input logic join_entry,
    input logic fetch,
    input logic [MSHR_W-1:0] cmd_idx,
    input logic [LINE_W-1:0] cmd_line,
    input logic [SEC_W-1:0] cmd_sector,
    input logic open_way,
    input logic [WAY_W-1:0] open_way_idx,
    input target_t target,

    // fetched sectors
    input logic fill_valid,
    input logic [MSHR_W-1:0] fill_entry,
    input logic [SEC_W-1:0] fill_sector,
    input fill_sector_t fill_data,
    output logic [LINE_W-1:0] fill_line,

    // results of applied targets
    output logic  rd_push,
    output rrsp_t rd_rsp,
    input  logic  rd_ok,
    output logic  wr_push,
    output wrsp_t wr_rsp,
    input  logic  wr_ok,

    // modified sectors of non-allocating entries
    output logic  drain_valid,
    output dreq_t drain_req,
    input  logic  drain_ready,

    // fill writes of allocating entries
    output logic  fill_out_valid,
    output sreq_t fill_out_req,
    input  logic  fill_out_ready
);

  typedef logic [LINE_SECTORS-1:0] sec_mask_t;

  // entry state
  logic [MSHRS-1:0] valid;
  logic [MSHRS-1:0] busy;
  logic [MSHRS-1:0] has_way;
  logic [MSHRS-1:0][WAY_W-1:0] way;
  logic [MSHRS-1:0][LINE_W-1:0] line;
  sec_mask_t [MSHRS-1:0] issued;
  sec_mask_t [MSHRS-1:0] have;
  sec_mask_t [MSHRS-1:0] dirty;
  logic [MSHRS-1:0][COUNT_W-1:0] count;

  // table as the write stage leaves it, for the lookups behind it
  logic [MSHRS-1:0] cmd_sel;
  logic [MSHRS-1:0] open_sel;
  logic [MSHRS-1:0] valid_view;
  logic [MSHRS-1:0] full_view;
  logic [MSHRS-1:0] has_way_view;
  logic [MSHRS-1:0][WAY_W-1:0] way_view;
  sec_mask_t [MSHRS-1:0] fetch_view;
  logic [MSHRS-1:0][LINE_W-1:0] line_view;

  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      cmd_sel[e] = cmd_idx == MSHR_W'(e);
      open_sel[e] = open && cmd_sel[e];
      valid_view[e] = valid[e] || open_sel[e];
      line_view[e] = open_sel[e] ? cmd_line : line[e];
      has_way_view[e] = open_sel[e] ? open_way : has_way[e];
      way_view[e] = open_sel[e] ? open_way_idx : way[e];
      if (open_sel[e]) begin
        full_view[e]  = TARGETS == 1;
        fetch_view[e] = sec_mask_t'(fetch) << cmd_sector;
      end else if (join_entry && cmd_sel[e]) begin
        full_view[e]  = count[e] == COUNT_W'(TARGETS - 1);
        fetch_view[e] = issued[e] | have[e] | (sec_mask_t'(fetch) << cmd_sector);
      end else begin
        full_view[e]  = count[e] == COUNT_W'(TARGETS);
        fetch_view[e] = issued[e] | have[e];
      end
    end
  end

  // line and set match in the read stage, registered into the compare stage
  logic [MSHRS-1:0] r_line_vec;
  logic [MSHRS-1:0] r_set_vec;
  logic [MSHRS-1:0] c_line_vec;
  logic [MSHRS-1:0] c_set_vec;
  logic c_same_line;
  logic c_same_set;
  logic [MSHRS-1:0] match_vec;
  logic [MSHRS-1:0] set_vec;

  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      r_set_vec[e] = valid_view[e] && line_view[e][SLICE_SET_W-1:0] == r_line[SLICE_SET_W-1:0];
      r_line_vec[e] = r_set_vec[e]
                   && line_view[e][LINE_W-1:SLICE_SET_W] == r_line[LINE_W-1:SLICE_SET_W];
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      c_line_vec  <= r_line_vec;
      c_set_vec   <= r_set_vec;
      c_same_line <= r_line == c_line;
      c_same_set  <= r_line[SLICE_SET_W-1:0] == c_line[SLICE_SET_W-1:0];
    end else begin
      c_line_vec  <= match_vec;
      c_set_vec   <= set_vec;
      c_same_line <= 1'b0;
      c_same_set  <= 1'b0;
    end
  end

  // an entry opened by the write stage is the one lookup behind it may also match
  assign match_vec = c_walk ? '0 : (c_line_vec & valid) | (c_same_line ? open_sel : '0);
  assign set_vec   = (c_set_vec & valid) | (c_same_set ? open_sel : '0);

  always_comb begin
    match_idx = '0;
    match_busy = 1'b0;
    match_full = 1'b0;
    match_has_way = 1'b0;
    match_fetch = '0;
    for (int e = 0; e < MSHRS; e++) begin
      if (match_vec[e]) begin
        match_idx = match_idx | MSHR_W'(e);
        match_busy = match_busy | busy[e];
        match_full = match_full | full_view[e];
        match_has_way = match_has_way | has_way_view[e];
        match_fetch = match_fetch | fetch_view[e];
      end
    end
    free_idx = '0;
    for (int e = MSHRS - 1; e >= 0; e--) begin
      if (!valid_view[e]) begin
        free_idx = MSHR_W'(e);
      end
    end
  end

  assign match = match_vec != '0;
  assign match_need_fetch = !match_fetch[c_sector];
  assign free_avail = valid_view != '1;

  // ways of the compare stage set that a miss will fill
  always_comb begin
    way_owned = '0;
    for (int e = 0; e < MSHRS; e++) begin
      if (set_vec[e] && has_way_view[e]) begin
        way_owned[way_view[e]] = 1'b1;
      end
    end
  end
  assign fill_line = line[fill_entry];

  // target list and fill buffer
  logic [TARGET_W-1:0] cmd_slot;

  assign cmd_slot = open ? '0 : count[cmd_idx][TARGET_W-1:0];

  logic target_rd_en;
  logic [MSHR_W+TARGET_W-1:0] target_rd_addr;
  target_t target_rd;

  glg_sram_1r1w #(
      .DEPTH(MSHRS * TARGETS),
      .WIDTH($bits(target_t))
  ) u_targets (
      .clk(clk),
      .wr_en(open || join_entry),
      .wr_addr({cmd_idx, cmd_slot}),
      .wr_data(target),
      .rd_en(target_rd_en),
      .rd_addr(target_rd_addr),
      .rd_data(target_rd)
  );

  logic fill_rd_en;
  logic [MSHR_W-1:0] fill_rd_addr;
  fill_sector_t [LINE_SECTORS-1:0] fill_rd;

  for (genvar s = 0; s < LINE_SECTORS; s++) begin : g_fill
    glg_sram_1r1w #(
        .DEPTH(MSHRS),
        .WIDTH($bits(fill_sector_t))
    ) u_fill (
        .clk(clk),
        .wr_en(fill_valid && fill_sector == SEC_W'(s)),
        .wr_addr(fill_entry),
        .wr_data(fill_data),
        .rd_en(fill_rd_en),
        .rd_addr(fill_rd_addr),
        .rd_data(fill_rd[s])
    );
  end

  // Entries whose fetches are all in are picked round-robin. An entry that a lookup in the
  // compare or write stage may still join is not picked, except where that lookup waits
  // for the entry (an allocating request behind a non-allocating miss).
  logic [MSHRS-1:0] ready_vec;
  logic [MSHRS-1:0] pick_vec;
  logic [MSHR_W-1:0] pick_idx;
  logic pick_en;
  logic pick;

  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      ready_vec[e] = valid[e] && !busy[e] && count[e] != '0 && issued[e] == '0
                  && !(c_valid && match_vec[e] && !full_view[e]
                       && (has_way_view[e] || !c_can_alloc))
                  && !(join_entry && cmd_sel[e]);
    end
    pick_idx = '0;
    for (int e = 0; e < MSHRS; e++) begin
      if (pick_vec[e]) begin
        pick_idx = pick_idx | MSHR_W'(e);
      end
    end
  end

  // the pointer is compared only where the arbiter has a lockstep copy
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MSHRS-1:0] pick_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  glg_rr_arb #(
      .N(MSHRS)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(ready_vec),
      .gnt(pick_vec),
      .advance(pick),
      .mask(pick_mask)
  );

  // step sequencer: targets in arrival order, then modified sectors
  logic seq_active;
  logic [MSHR_W-1:0] seq_entry;
  logic [COUNT_W-1:0] seq_count;
  logic [COUNT_W-1:0] seq_idx;
  sec_mask_t seq_out;
  logic seq_first;
  logic seq_alloc;
  logic seq_pair;
  logic step_target;
  logic step_out;
  logic [SEC_W-1:0] step_sector;
  sec_mask_t step_rest;
  logic step_last;
  logic s1_fire;

  always_comb begin
    step_sector = '0;
    for (int s = LINE_SECTORS - 1; s >= 0; s--) begin
      if (seq_out[s]) begin
        step_sector = SEC_W'(s);
      end
    end
  end

  // An entry ends with its last fill or drain write, because the tags already hold its valid
  // bits. Each target step of a fill whose targets are all reads also writes out one sector,
  // as reads leave the line unchanged, and an allocating read sweep runs at a sector a cycle.
  assign step_target = seq_idx < seq_count;
  assign step_out = seq_out != '0 && (!step_target || seq_pair);
  assign step_rest = step_out ? seq_out & (seq_out - 1'b1) : seq_out;
  assign step_last = (!step_target || seq_idx == seq_count - 1'b1) && step_rest == '0;

  // execute stage
  logic s2_valid;
  logic s2_target;
  logic s2_out;
  logic s2_alloc;
  logic s2_first;
  logic s2_last;
  logic [MSHR_W-1:0] s2_entry;
  logic [SEC_W-1:0] s2_sector;
  logic s2_fire;
  fill_sector_t [LINE_SECTORS-1:0] work;
  fill_sector_t [LINE_SECTORS-1:0] line_src;
  fill_sector_t [LINE_SECTORS-1:0] line_new;
  logic [SEC_W-1:0] exec_sector;
  fill_sector_t exec_src;
  fill_sector_t exec_new;
  fill_sector_t out_src;
  logic exec_err;
  logic [BUSER_W-1:0] exec_old;

  assign s1_fire = seq_active && (!s2_valid || s2_fire);
  assign pick_en = !seq_active || (s1_fire && step_last);
  assign pick = pick_en && ready_vec != '0;
  assign target_rd_en = s1_fire && step_target;
  assign target_rd_addr = {seq_entry, seq_idx[TARGET_W-1:0]};
  assign fill_rd_en = s1_fire && seq_first;
  assign fill_rd_addr = seq_entry;

  // A step reads one sector of the line, a target's or the one written out, through a
  // single select that the responses, the drain and the fill write share.
  assign line_src = s2_first ? fill_rd : work;
  assign exec_sector = s2_target ? target_rd.sector : s2_sector;
  assign exec_src = line_src[exec_sector];
  assign out_src = line_src[s2_sector];

  glg_mshr_apply u_apply (
      .target(target_rd),
      .old_sector(exec_src),
      .new_sector(exec_new),
      .err(exec_err),
      .old_value(exec_old)
  );

  always_comb begin
    for (int s = 0; s < LINE_SECTORS; s++) begin
      line_new[s] = (s2_target && exec_sector == SEC_W'($unsigned(s))) ? exec_new : line_src[s];
    end
  end

  // poison of each half of the sector, as the dram and the ports see it
  logic [HALVES-1:0] exec_half_poison;

  assign exec_half_poison = poisoned_halves(exec_src.poison);

  assign rd_push = s2_valid && s2_target && target_rd.kind == REQ_READ && rd_ok
      && (!s2_out || fill_out_ready);
  assign rd_rsp.port = target_rd.port;
  assign rd_rsp.tag = target_rd.tag;
  assign rd_rsp.err = 1'b0;
  assign rd_rsp.poison = exec_half_poison;
  assign rd_rsp.data = exec_src.data;

  assign wr_push = s2_valid && s2_target && target_rd.kind != REQ_READ && wr_ok;
  assign wr_rsp.port = target_rd.port;
  assign wr_rsp.tag = target_rd.tag;
  assign wr_rsp.err = exec_err;
  assign wr_rsp.old = exec_old;

  assign drain_valid = s2_valid && s2_out && !s2_alloc;
  assign drain_req.write = 1'b1;
  assign drain_req.dsec = {line[s2_entry], s2_sector};
  assign drain_req.tag = '0;
  assign drain_req.mask = '1;
  assign drain_req.poison = exec_half_poison;
  assign drain_req.data = exec_src.data;

  // fill write, keeping poison per granule, to the row of the slice's set in the partition
  logic [SET_W-1:0] s2_set;

  assign s2_set = {SLICE_W'(SLICE), line[s2_entry][SLICE_SET_W-1:0]};

  always_comb begin
    fill_out_req = '0;
    fill_out_req.internal = 1'b1;
    fill_out_req.kind = REQ_WRITE;
    fill_out_req.dram = 1'b1;
    fill_out_req.slice = SLICE_W'(SLICE);
    fill_out_req.quad = s2_sector ^ s2_set[QUAD_W-1:0];
    fill_out_req.row = {way[s2_entry], s2_set};
    fill_out_req.dsec = {line[s2_entry], s2_sector};
    fill_out_req.poison = out_src.poison;
    fill_out_req.strb = '1;
    fill_out_req.data = out_src.data;
  end

  // a paired step pushes its response and its fill write in the same cycle or neither
  assign fill_out_valid = s2_valid && s2_out && s2_alloc && (!s2_target || rd_ok);

  assign s2_fire = s2_target ? rd_push || wr_push
                             : (drain_valid && drain_ready) || (fill_out_valid && fill_out_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_active <= 1'b0;
      s2_valid   <= 1'b0;
    end else begin
      if (pick) begin
        seq_active <= 1'b1;
      end else if (s1_fire && step_last) begin
        seq_active <= 1'b0;
      end
      if (s1_fire) begin
        s2_valid <= 1'b1;
      end else if (s2_fire) begin
        s2_valid <= 1'b0;
      end
    end
  end

  // the index alone is reset, because its mapped load of zero keeps an unknown old value in
  // a gate-level run that starts from x or from a random state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_idx <= '0;
    end else if (pick) begin
      seq_entry <= pick_idx;
      seq_count <= count[pick_idx];
      seq_idx   <= '0;
      seq_out   <= has_way[pick_idx] ? have[pick_idx] : dirty[pick_idx];
      seq_first <= 1'b1;
      seq_alloc <= has_way[pick_idx];
      seq_pair  <= has_way[pick_idx] && dirty[pick_idx] == '0;
    end else if (s1_fire) begin
      seq_first <= 1'b0;
      if (step_target) begin
        seq_idx <= seq_idx + 1'b1;
      end
      seq_out <= step_rest;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_fire) begin
      s2_target <= step_target;
      s2_out    <= step_out;
      s2_alloc  <= seq_alloc;
      s2_first  <= seq_first;
      s2_last   <= step_last;
      s2_entry  <= seq_entry;
      s2_sector <= step_sector;
    end
    if (s2_fire) begin
      work <= line_new;
    end
  end

  // entry updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      busy  <= '0;
    end else begin
      if (open) begin
        valid[cmd_idx] <= 1'b1;
        busy[cmd_idx]  <= 1'b0;
      end
      if (pick) begin
        busy[pick_idx] <= 1'b1;
      end
      if (s2_fire && s2_last) begin
        valid[s2_entry] <= 1'b0;
        busy[s2_entry]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open) begin
      line[cmd_idx] <= cmd_line;
      way[cmd_idx]  <= open_way_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
      has_way <= '0;
      have <= '0;
      dirty <= '0;
      count <= '0;
    end else begin
      for (int e = 0; e < MSHRS; e++) begin
        if (open_sel[e]) begin
          issued[e] <= sec_mask_t'(fetch) << cmd_sector;
          has_way[e] <= open_way;
          have[e] <= '0;
          dirty[e] <= sec_mask_t'(target.kind != REQ_READ) << cmd_sector;
          count[e] <= COUNT_W'(1);
        end else begin
          if (join_entry && cmd_sel[e]) begin
            count[e] <= count[e] + 1'b1;
            if (target.kind != REQ_READ) begin
              dirty[e][cmd_sector] <= 1'b1;
            end
          end
          for (int s = 0; s < LINE_SECTORS; s++) begin
            if (fill_valid && fill_entry == MSHR_W'(e) && fill_sector == SEC_W'(s)) begin
              issued[e][s] <= 1'b0;
              have[e][s]   <= 1'b1;
            end else if (join_entry && fetch && cmd_sel[e] && cmd_sector == SEC_W'(s)) begin
              issued[e][s] <= 1'b1;
            end
          end
        end
      end
    end
  end

endmodule
