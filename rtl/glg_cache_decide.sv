module glg_cache_decide
  import glg_pkg::*;
  import glg_cache_pkg::*;
(
    // compare stage
    input logic c_valid,
    input logic c_walk,
    input req_kind_e req_kind,
    input logic req_alloc,
    input logic [SEC_W-1:0] c_sector,
    input logic c_hit,
    input logic sector_valid,
    input logic [WAYS-1:0] class_ways,

    // miss entry of the line
    input logic match,
    input logic match_busy,
    input logic match_full,
    input logic match_need_fetch,
    input logic match_has_way,
    input logic [LINE_SECTORS-1:0] match_fetch,
    input logic free_avail,

    // line leaving its way
    input logic evict_valid,
    input logic [LINE_SECTORS-1:0] evict_sector_dirty,
    input logic evict_owned,

    // room downstream
    input logic wb_pending,
    input logic wb_free,
    input logic evict_room,
    input logic hit_room,
    input logic dram_space,
    input logic slot_avail,
    input logic rd_reserve_ok,
    input logic wr_reserve_ok,

    output logic act,
    output logic is_read,
    output logic can_alloc,
    output logic act_hit,
    output logic act_join,
    output logic act_sector_miss,
    output logic act_line_miss,
    output logic do_hit,
    output logic do_join,
    output logic do_open,
    output logic do_line_miss,
    output logic do_fetch,
    output logic do_read,
    output logic do_write,
    output logic do_walk,
    output logic do_evict,
    output logic advance
);

  logic is_atomic;
  logic sector_hit;
  logic wants_entry;
  logic evict_dirty;
  logic act_noalloc;
  logic act_direct;
  logic ok_hit;
  logic ok_join;
  logic ok_open;
  logic ok_evict;

  assign act = c_valid && !c_walk;
  assign is_read = req_kind == REQ_READ;
  assign is_atomic = req_kind == REQ_ATOMIC;
  assign sector_hit = sector_valid && !(match && match_fetch[c_sector]);
  assign can_alloc = req_alloc && class_ways != '0;
  assign wants_entry = can_alloc || is_atomic;

  // Requests wait for a sector still in the write-back buffer, for an entry being
  // applied, and, when they would allocate, for a non-allocating entry of their line,
  // so that the tag state depends only on the order of lookups.
  always_comb begin
    act_hit = 1'b0;
    act_join = 1'b0;
    act_sector_miss = 1'b0;
    act_line_miss = 1'b0;
    act_noalloc = 1'b0;
    act_direct = 1'b0;
    if (act && !(wb_pending && !sector_hit)) begin
      if (match) begin
        if (match_busy) begin
          act_hit = 1'b0;
        end else if (sector_hit) begin
          act_hit = 1'b1;
        end else if (!match_has_way && can_alloc) begin
          act_join = 1'b0;
        end else if (!match_need_fetch || wants_entry) begin
          act_join = 1'b1;
        end else begin
          act_direct = 1'b1;
        end
      end else if (c_hit) begin
        if (sector_hit) begin
          act_hit = 1'b1;
        end else if (wants_entry) begin
          act_sector_miss = 1'b1;
        end else begin
          act_direct = 1'b1;
        end
      end else if (can_alloc) begin
        act_line_miss = 1'b1;
      end else if (is_atomic) begin
        act_noalloc = 1'b1;
      end else begin
        act_direct = 1'b1;
      end
    end
  end

  assign evict_dirty = evict_sector_dirty != '0;
  assign ok_evict = !evict_owned && (!evict_dirty || (wb_free && evict_room));
  assign ok_hit = hit_room;
  assign ok_join = !match_full && (!match_need_fetch || dram_space);
  assign ok_open = free_avail && dram_space;

  assign do_hit = act_hit && ok_hit;
  assign do_join = act_join && ok_join;
  assign do_line_miss = act_line_miss && ok_open && ok_evict;
  assign do_open = ((act_sector_miss || act_noalloc) && ok_open) || do_line_miss;
  assign do_fetch = do_open || (do_join && match_need_fetch);
  assign do_read = act_direct && is_read && dram_space && slot_avail && rd_reserve_ok;
  assign do_write = act_direct && !is_read && dram_space && wr_reserve_ok;
  assign do_walk = c_valid && c_walk && (!evict_valid || ok_evict);
  assign do_evict = (do_line_miss || do_walk) && evict_dirty;
  assign advance = do_hit || do_join || do_open || do_read || do_write || do_walk;

endmodule
