module glg_mshr
  import glg_pkg::*;
  import glg_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // match against the request in the lookup stage
    input logic [LINE_W-1:0] look_line,
    input logic [SEC_W-1:0] look_sector,
    output logic match,
    output logic [MSHR_W-1:0] match_idx,
    output logic match_busy,
    output logic match_full,
    output logic match_need_fetch,
    output logic match_has_way,
    output logic [WAYS-1:0] way_owned,
    output logic free_avail,
    output logic [MSHR_W-1:0] free_idx,

    // lookup decisions
    input logic open,
    input logic join_entry,
    input logic fetch,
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

    // fill writes of allocating entries, then their tag update
    output logic fill_out_valid,
    output sreq_t fill_out_req,
    input logic fill_out_ready,
    output logic retire_valid,
    output logic [SET_W-1:0] retire_set,
    output logic [WAY_W-1:0] retire_way,
    output logic [LINE_SECTORS-1:0] retire_sv,
    output logic [LINE_SECTORS-1:0] retire_sd,
    input logic retire_ready,
    input logic retire_done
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

  // parallel match of the lookup line
  logic [MSHRS-1:0] hit_vec;

  always_comb begin
    match_idx = '0;
    free_idx  = '0;
    for (int e = 0; e < MSHRS; e++) begin
      hit_vec[e] = valid[e] && line[e] == look_line;
      if (hit_vec[e]) begin
        match_idx = match_idx | MSHR_W'(e);
      end
    end
    for (int e = MSHRS - 1; e >= 0; e--) begin
      if (!valid[e]) begin
        free_idx = MSHR_W'(e);
      end
    end
  end

  assign match = hit_vec != '0;
  assign match_busy = busy[match_idx];
  assign match_full = count[match_idx] == COUNT_W'(TARGETS);
  assign match_need_fetch = !issued[match_idx][look_sector] && !have[match_idx][look_sector];
  assign match_has_way = has_way[match_idx];
  assign free_avail = valid != '1;

  // ways of the lookup set that a miss will fill
  always_comb begin
    way_owned = '0;
    for (int e = 0; e < MSHRS; e++) begin
      if (valid[e] && has_way[e] && line[e][SET_W-1:0] == look_line[SET_W-1:0]) begin
        way_owned[way[e]] = 1'b1;
      end
    end
  end
  assign fill_line = line[fill_entry];

  // target list and fill buffer
  logic [  MSHR_W-1:0] cmd_idx;
  logic [TARGET_W-1:0] cmd_slot;

  assign cmd_idx  = open ? free_idx : match_idx;
  assign cmd_slot = open ? '0 : count[match_idx][TARGET_W-1:0];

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

  // entries whose fetches are all in, picked round-robin
  logic [MSHRS-1:0] ready_vec;
  logic [MSHRS-1:0] pick_vec;
  logic [MSHR_W-1:0] pick_idx;
  logic pick_en;
  logic pick;

  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      ready_vec[e] = valid[e] && !busy[e] && count[e] != '0 && issued[e] == '0
                  && !(join_entry && match_idx == MSHR_W'(e));
    end
    pick_idx = '0;
    for (int e = 0; e < MSHRS; e++) begin
      if (pick_vec[e]) begin
        pick_idx = pick_idx | MSHR_W'(e);
      end
    end
  end

  glg_rr_arb #(
      .N(MSHRS)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(ready_vec),
      .gnt(pick_vec),
      .advance(pick)
  );

  // step sequencer: targets in arrival order, then modified sectors
  logic seq_active;
  logic [MSHR_W-1:0] seq_entry;
  logic [COUNT_W-1:0] seq_count;
  logic [COUNT_W-1:0] seq_idx;
  sec_mask_t seq_out;
  logic seq_first;
  logic seq_alloc;
  logic seq_retire;
  logic step_target;
  logic step_retire;
  logic [SEC_W-1:0] step_sector;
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

  // allocating entries end with a tag update, the others with their last write
  assign step_target = seq_idx < seq_count;
  assign step_retire = !step_target && seq_out == '0;

  always_comb begin
    if (step_target) begin
      step_last = seq_idx == seq_count - 1'b1 && seq_out == '0 && !seq_retire;
    end else if (step_retire) begin
      step_last = 1'b1;
    end else begin
      step_last = (seq_out & (seq_out - 1'b1)) == '0 && !seq_retire;
    end
  end

  // execute stage
  logic s2_valid;
  logic s2_target;
  logic s2_retire;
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
  fill_sector_t exec_new;
  logic exec_err;
  logic [BUSER_W-1:0] exec_old;

  assign s1_fire = seq_active && (!s2_valid || s2_fire);
  assign pick_en = !seq_active || (s1_fire && step_last);
  assign pick = pick_en && ready_vec != '0;
  assign target_rd_en = s1_fire && step_target;
  assign target_rd_addr = {seq_entry, seq_idx[TARGET_W-1:0]};
  assign fill_rd_en = s1_fire && seq_first;
  assign fill_rd_addr = seq_entry;

  assign line_src = s2_first ? fill_rd : work;
  assign exec_sector = s2_target ? target_rd.sector : s2_sector;

  glg_mshr_apply u_apply (
      .target(target_rd),
      .old_sector(line_src[exec_sector]),
      .new_sector(exec_new),
      .err(exec_err),
      .old_value(exec_old)
  );

  always_comb begin
    line_new = line_src;
    if (s2_target) begin
      line_new[exec_sector] = exec_new;
    end
  end

  assign rd_push = s2_valid && s2_target && target_rd.kind == REQ_READ && rd_ok;
  assign rd_rsp.port = target_rd.port;
  assign rd_rsp.tag = target_rd.tag;
  assign rd_rsp.err = exec_err;
  assign rd_rsp.poison = exec_err;
  assign rd_rsp.data = line_src[exec_sector].data;

  assign wr_push = s2_valid && s2_target && target_rd.kind != REQ_READ && wr_ok;
  assign wr_rsp.port = target_rd.port;
  assign wr_rsp.tag = target_rd.tag;
  assign wr_rsp.err = exec_err;
  assign wr_rsp.old = exec_old;

  assign drain_valid = s2_valid && !s2_target && !s2_retire && !s2_alloc;
  assign drain_req.write = 1'b1;
  assign drain_req.dsec = {line[s2_entry], s2_sector};
  assign drain_req.tag = '0;
  assign drain_req.mask = '1;
  assign drain_req.poison = line_src[s2_sector].poison != '0;
  assign drain_req.data = line_src[s2_sector].data;

  // fill write: a sector with any poisoned granule is written poisoned whole
  logic [SET_W-1:0] s2_set;

  assign s2_set = line[s2_entry][SET_W-1:0];

  always_comb begin
    fill_out_req = '0;
    fill_out_req.internal = 1'b1;
    fill_out_req.kind = REQ_WRITE;
    fill_out_req.dram = 1'b1;
    fill_out_req.quad = s2_sector ^ s2_set[QUAD_W-1:0];
    fill_out_req.row = {way[s2_entry], s2_set};
    fill_out_req.dsec = {line[s2_entry], s2_sector};
    fill_out_req.poison = line_src[s2_sector].poison != '0;
    fill_out_req.strb = '1;
    fill_out_req.data = line_src[s2_sector].data;
  end

  assign fill_out_valid = s2_valid && !s2_target && !s2_retire && s2_alloc;

  assign retire_valid = s2_valid && s2_retire;
  assign retire_set = s2_set;
  assign retire_way = way[s2_entry];
  assign retire_sv = have[s2_entry];
  assign retire_sd = dirty[s2_entry];

  assign s2_fire = rd_push || wr_push || (drain_valid && drain_ready)
                || (fill_out_valid && fill_out_ready) || (retire_valid && retire_ready);

  // the entry of a tag update is freed when the update is written
  logic [MSHR_W-1:0] retire_entry;

  always_ff @(posedge clk) begin
    if (retire_valid && retire_ready) begin
      retire_entry <= s2_entry;
    end
  end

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

  always_ff @(posedge clk) begin
    if (pick) begin
      seq_entry <= pick_idx;
      seq_count <= count[pick_idx];
      seq_idx <= '0;
      seq_out <= has_way[pick_idx] ? have[pick_idx] : dirty[pick_idx];
      seq_first <= 1'b1;
      seq_alloc <= has_way[pick_idx];
      seq_retire <= has_way[pick_idx];
    end else if (s1_fire) begin
      seq_first <= 1'b0;
      if (step_target) begin
        seq_idx <= seq_idx + 1'b1;
      end else if (step_retire) begin
        seq_retire <= 1'b0;
      end else begin
        seq_out[step_sector] <= 1'b0;
      end
    end
    if (s1_fire) begin
      s2_target <= step_target;
      s2_retire <= step_retire;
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
        valid[free_idx] <= 1'b1;
        busy[free_idx]  <= 1'b0;
      end
      if (pick) begin
        busy[pick_idx] <= 1'b1;
      end
      if (s2_fire && s2_last && !s2_alloc) begin
        valid[s2_entry] <= 1'b0;
        busy[s2_entry]  <= 1'b0;
      end
      if (retire_done) begin
        valid[retire_entry] <= 1'b0;
        busy[retire_entry]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open) begin
      line[free_idx] <= look_line;
      way[free_idx]  <= open_way_idx;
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
        if (open && free_idx == MSHR_W'(e)) begin
          issued[e] <= sec_mask_t'(fetch) << look_sector;
          has_way[e] <= open_way;
          have[e] <= '0;
          dirty[e] <= sec_mask_t'(target.kind != REQ_READ) << look_sector;
          count[e] <= COUNT_W'(1);
        end else begin
          if (join_entry && match_idx == MSHR_W'(e)) begin
            count[e] <= count[e] + 1'b1;
            if (target.kind != REQ_READ) begin
              dirty[e][look_sector] <= 1'b1;
            end
          end
          for (int s = 0; s < LINE_SECTORS; s++) begin
            if (fill_valid && fill_entry == MSHR_W'(e) && fill_sector == SEC_W'(s)) begin
              issued[e][s] <= 1'b0;
              have[e][s]   <= 1'b1;
            end else if (join_entry && fetch && match_idx == MSHR_W'(e)
                       && look_sector == SEC_W'(s)) begin
              issued[e][s] <= 1'b1;
            end
          end
        end
      end
    end
  end

endmodule
