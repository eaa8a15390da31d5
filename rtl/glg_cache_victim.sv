module glg_cache_victim
  import glg_pkg::*;
  import glg_cache_pkg::*;
(
    input set_t c_set,
    input logic [SEC_W-1:0] c_sector,
    input logic [WAYS-1:0] c_hit_way,
    input logic c_walk,
    input logic [WAY_W-1:0] c_walk_way,
    input logic accel,
    input logic [WAYS-1:0] class_ways,
    input logic [WAYS-1:0] way_owned,

    // replacement state update
    input logic touch,
    input logic [WAYS-1:0] touch_way,
    output repl_t next_repl,

    output logic [WAYS-1:0] victim,
    output logic [WAY_W-1:0] victim_idx,
    output logic sector_valid,

    // the line leaving a way: the victim of a miss, or the line of a walk step
    output logic [WAY_W-1:0] evict_idx,
    output logic evict_valid,
    output logic [LINE_TAG_W-1:0] evict_tag,
    output logic [LINE_SECTORS-1:0] evict_sector_dirty,
    output logic evict_owned
);

  logic [WAYS-1:0] evict_sel;

  glg_tag_repl u_repl (
      .state(c_set.repl),
      .accel(accel),
      .candidates(class_ways),
      .victim(victim),
      .touch(touch),
      .touch_way(touch_way),
      .next_state(next_repl)
  );

  always_comb begin
    evict_sel = c_walk ? WAYS'(1) << c_walk_way : victim;
    victim_idx = '0;
    evict_valid = 1'b0;
    evict_tag = '0;
    evict_sector_dirty = '0;
    evict_owned = 1'b0;
    sector_valid = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (victim[w]) begin
        victim_idx = victim_idx | WAY_W'(w);
      end
      if (evict_sel[w]) begin
        evict_valid = evict_valid | c_set.way[w].valid;
        evict_tag = evict_tag | c_set.way[w].tag;
        evict_sector_dirty = evict_sector_dirty | c_set.way[w].sector_dirty;
        evict_owned = evict_owned | way_owned[w];
      end
      if (c_hit_way[w]) begin
        sector_valid = sector_valid | c_set.way[w].sector_valid[c_sector];
      end
    end
    if (!evict_valid) begin
      evict_sector_dirty = '0;
    end
    evict_idx = c_walk ? c_walk_way : victim_idx;
  end

endmodule
