module glg_dram_queue
  import glg_pkg::*;
#(
    parameter  bit WRITE   = 1'b0,
    localparam int ENTRIES = 32,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic [7:0] age_cap,

    // allocation
    output logic [IDX_W-1:0] free_idx,
    output logic [IDX_W:0] used,
    input logic alloc,
    input logic [DSEC_W-1:0] alloc_dsec,
    input logic [DRAM_BANK_W-1:0] alloc_bank,
    input logic [DRAM_TAG_W-1:0] alloc_tag,
    input logic alloc_blocked,
    input logic [IDX_W-1:0] alloc_block_idx,
    input logic [STRB_W-1:0] alloc_mask,
    input logic [HALVES-1:0] alloc_poison,

    // sector match
    input logic [DSEC_W-1:0] cam_dsec,
    output logic [ENTRIES-1:0] cam_match,
    output logic [IDX_W-1:0] cam_youngest,
    output logic cam_youngest_full,
    output logic [HALVES-1:0] cam_youngest_poison,
    input logic [ENTRIES-1:0] promote,

    // the other queue, for dependency release
    input  logic [ENTRIES-1:0] other_queued,
    output logic [ENTRIES-1:0] queued,

    // issue and release
    input logic issue,
    input logic [IDX_W-1:0] issue_idx,
    input logic release_en,
    input logic [IDX_W-1:0] release_idx,

    // bank state
    input logic [DRAM_BANKS-1:0] open,
    input logic [DRAM_BANKS-1:0][DRAM_ROW_W-1:0] open_row,
    input logic [DRAM_BANKS-1:0] bank_col_ok,
    input logic [3:0] group_col_ok,
    input logic [DRAM_BANKS-1:0] bank_act_ok,
    input logic [DRAM_BANKS-1:0] bank_pre_ok,

    // picks
    output logic col_valid,
    output logic [IDX_W-1:0] col_idx,
    output logic [DRAM_BANK_W-1:0] col_bank,
    output logic [DRAM_COL_W-1:0] col_col,
    output logic [DRAM_TAG_W-1:0] col_tag,
    output logic act_valid,
    output logic [DRAM_BANK_W-1:0] act_bank,
    output logic [DRAM_ROW_W-1:0] act_row,
    output logic pre_valid,
    output logic [DRAM_BANK_W-1:0] pre_bank,

    // summaries
    output logic [DRAM_BANKS-1:0] bank_hit_any,
    output logic [DRAM_BANKS-1:0] bank_hit_two,
    output logic [DRAM_BANKS-1:0] bank_demand,
    output logic any_ready,
    output logic any_promoted,
    output logic [IDX_W:0] queued_count
);

  typedef logic [ENTRIES-1:0] vec_t;

  // entry state
  vec_t valid;
  vec_t blocked;
  vec_t promoted;
  vec_t hit;
  vec_t aged;
  vec_t older[ENTRIES];
  logic [DSEC_W-1:0] dsec[ENTRIES];
  logic [DRAM_BANK_W-1:0] bank[ENTRIES];
  logic [DRAM_TAG_W-1:0] tag[ENTRIES];
  logic [IDX_W-1:0] block_idx[ENTRIES];
  logic [7:0] age[ENTRIES];
  vec_t full;
  logic [HALVES-1:0] poison[ENTRIES];

  localparam int ROW_LSB = DRAM_COL_W + DRAM_BANK_W;

  function automatic logic [IDX_W-1:0] encode(vec_t onehot);
    logic [IDX_W-1:0] index;
    index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (onehot[i]) index = index | IDX_W'(i);
    end
    return index;
  endfunction

  // oldest candidate, by the age matrix
  function automatic vec_t pick_oldest(vec_t candidates, vec_t age_rows[ENTRIES]);
    vec_t chosen;
    for (int i = 0; i < ENTRIES; i++) chosen[i] = candidates[i] && !(|(candidates & age_rows[i]));
    return chosen;
  endfunction

  // banks named by at least two rows, by a pairwise tree
  function automatic logic [DRAM_BANKS-1:0] more_than_one(logic [ENTRIES-1:0][DRAM_BANKS-1:0] rows);
    logic [ENTRIES-1:0][DRAM_BANKS-1:0] any_set;
    logic [ENTRIES-1:0][DRAM_BANKS-1:0] two_set;
    any_set = rows;
    two_set = '0;
    for (int width = ENTRIES / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        two_set[k] = two_set[2*k] | two_set[2*k+1] | (any_set[2*k] & any_set[2*k+1]);
        any_set[k] = any_set[2*k] | any_set[2*k+1];
      end
    end
    return two_set[0];
  endfunction

  vec_t younger[ENTRIES];
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) younger[i][j] = older[j][i];
    end
  end

  // free slot
  always_comb begin
    free_idx = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!valid[i]) free_idx = IDX_W'(i);
    end
  end

  always_comb begin
    used = '0;
    queued_count = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      used = used + (IDX_W + 1)'(valid[i]);
      queued_count = queued_count + (IDX_W + 1)'(queued[i]);
    end
  end

  // sector match against queued entries
  vec_t youngest_match;
  logic [IDX_W-1:0] youngest_idx;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) cam_match[i] = queued[i] && dsec[i] == cam_dsec;
    youngest_match = pick_oldest(cam_match, younger);
    youngest_idx   = encode(youngest_match);
  end
  assign cam_youngest = youngest_idx;
  assign cam_youngest_full = full[youngest_idx];
  assign cam_youngest_poison = poison[youngest_idx];

  // entry update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      queued <= '0;
      blocked <= '0;
      promoted <= '0;
      aged <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        older[i] <= '0;
        age[i]   <= '0;
      end
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        age[i] <= (age[i] == 8'hff) ? age[i] : age[i] + 1'b1;
        aged[i] <= age[i] >= age_cap;
        older[i][free_idx] <= !alloc && older[i][free_idx];

        // a dependency ends once its entry has left the other queue
        if (blocked[i] && !other_queued[block_idx[i]]) blocked[i] <= 1'b0;
        if (WRITE && promote[i]) promoted[i] <= 1'b1;
      end

      if (issue) begin
        queued[issue_idx]   <= 1'b0;
        promoted[issue_idx] <= 1'b0;
      end
      if (release_en) valid[release_idx] <= 1'b0;

      if (alloc) begin
        valid[free_idx] <= 1'b1;
        queued[free_idx] <= 1'b1;
        blocked[free_idx] <= alloc_blocked;
        promoted[free_idx] <= 1'b0;
        age[free_idx] <= '0;
        aged[free_idx] <= 1'b0;
        older[free_idx] <= queued;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      dsec[free_idx] <= alloc_dsec;
      bank[free_idx] <= alloc_bank;
      tag[free_idx] <= alloc_tag;
      block_idx[free_idx] <= alloc_block_idx;
      full[free_idx] <= WRITE && (&alloc_mask);
      poison[free_idx] <= WRITE ? alloc_poison : '0;
    end
  end

  // row hits, one cycle behind the bank state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++)
      hit[i] <= open[bank[i]] && open_row[bank[i]] == dsec[i][DSEC_W-1:ROW_LSB];

      // the slot still holds the previous sector this cycle
      if (alloc) hit[free_idx] <= 1'b0;
    end
  end

  // per-bank summaries, reduced over one-hot banks so no entry waits on the one before it
  vec_t live;
  logic [DRAM_BANKS-1:0] bank_aged_hit;
  logic [ENTRIES-1:0][DRAM_BANKS-1:0] bank_onehot;
  logic [ENTRIES-1:0][DRAM_BANKS-1:0] hit_rows;
  assign live = queued & ~blocked;
  always_comb begin
    bank_hit_any  = '0;
    bank_aged_hit = '0;
    bank_demand   = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      bank_onehot[i] = DRAM_BANKS'(1) << bank[i];
      hit_rows[i] = (queued[i] && hit[i]) ? bank_onehot[i] : '0;
      bank_hit_any = bank_hit_any | hit_rows[i];
      bank_aged_hit = bank_aged_hit | ((live[i] && aged[i] && hit[i]) ? bank_onehot[i] : '0);
      bank_demand = bank_demand | (queued[i] ? bank_onehot[i] : '0);
    end
    bank_hit_two = more_than_one(hit_rows);
  end

  assign any_ready = |live;
  assign any_promoted = |(live & promoted);

  // candidates
  vec_t col_cand;
  vec_t act_cand;
  vec_t pre_cand;
  vec_t col_pick;
  vec_t act_pick;
  vec_t ahead[ENTRIES];

  // a promoted entry goes ahead of every entry that is not, and age decides
  // within each class
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      ahead[i] = promoted[i] ? older[i] & promoted : older[i] | promoted;
    end
  end

  vec_t pre_pick;
  vec_t aged_pick;
  logic [DRAM_BANKS-1:0] pre_force;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      col_cand[i] = live[i] && hit[i] && open[bank[i]] && bank_col_ok[bank[i]] && !pre_force[bank[i]]
          && group_col_ok[bank[i][3:2]];
      act_cand[i] = live[i] && bank_act_ok[bank[i]];
      pre_cand[i] = live[i] && !hit[i] && open[bank[i]] && bank_pre_ok[bank[i]]
          && (!bank_hit_any[bank[i]] || pre_force[bank[i]]);
    end
    col_pick  = pick_oldest(col_cand, ahead);
    act_pick  = pick_oldest(act_cand, ahead);
    pre_pick  = pick_oldest(pre_cand, older);

    // a promoted write outranks age, so the two never fight over one bank
    aged_pick = pick_oldest(live & (any_promoted ? promoted : aged), older);
  end

  // fields of a one-hot pick, by and-or so the bank is not muxed behind an encoder
  function automatic logic [DRAM_BANK_W-1:0] bank_at(vec_t onehot);
    logic [DRAM_BANK_W-1:0] value;
    value = '0;
    for (int i = 0; i < ENTRIES; i++) value = value | (onehot[i] ? bank[i] : '0);
    return value;
  endfunction

  function automatic logic [DRAM_COL_W-1:0] col_at(vec_t onehot);
    logic [DRAM_COL_W-1:0] value;
    value = '0;
    for (int i = 0; i < ENTRIES; i++) value = value | (onehot[i] ? dsec[i][DRAM_COL_W-1:0] : '0);
    return value;
  endfunction

  function automatic logic [DRAM_ROW_W-1:0] row_at(vec_t onehot);
    logic [DRAM_ROW_W-1:0] value;
    value = '0;
    for (int i = 0; i < ENTRIES; i++) value = value | (onehot[i] ? dsec[i][DSEC_W-1:ROW_LSB] : '0);
    return value;
  endfunction

  assign col_valid = |col_pick;
  assign col_idx   = encode(col_pick);
  assign col_bank  = bank_at(col_pick);
  assign col_col   = col_at(col_pick);
  assign col_tag   = tag[col_idx];
  assign act_valid = |act_pick;
  assign act_bank  = bank_at(act_pick);
  assign act_row   = row_at(act_pick);
  assign pre_valid = |pre_pick;
  assign pre_bank  = bank_at(pre_pick);

  // An aged request switches the row of its bank only once no aged request
  // hits the open row. Otherwise two streams aged in one bank would swap rows
  // after every column. The search is registered and so one cycle old when it
  // is used, which only delays a hold or forced precharge by a cycle, because
  // every command is still checked against the current bank timers.
  logic [DRAM_BANK_W-1:0] aged_bank_next;
  logic aged_hit_next;
  always_comb begin
    aged_bank_next = bank_at(aged_pick);
    aged_hit_next  = |(aged_pick & hit);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_force <= '0;
    end else begin
      pre_force <= (|aged_pick && open[aged_bank_next] && !aged_hit_next && !bank_aged_hit[aged_bank_next]) ?
          DRAM_BANKS'(1) << aged_bank_next : '0;
    end
  end

endmodule
