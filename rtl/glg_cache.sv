module glg_cache
  import glg_pkg::*;
  import glg_cache_pkg::*;
#(
    parameter int PART = 0,
    parameter int QUAD_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    glg_cfg_if.unit cfg,

    // dram-space lane
    glg_sreq_if.dst lane,

    // hits, victim reads and fills toward the quadrant arbiter
    glg_sreq_if.src bank_req[QUADS],
    input logic [QUADS-1:0] int_rd_valid,
    input bank_rd_t [QUADS-1:0] int_rd,
    /* verilator lint_off UNUSEDSIGNAL */
    // fill writes need no acknowledgement, the quadrant queues keep their order
    input logic [QUADS-1:0] int_ack_valid,
    input bank_ack_t [QUADS-1:0] int_ack,
    /* verilator lint_on UNUSEDSIGNAL */

    // responses served from the dram side
    glg_rrsp_if.src rrsp,
    glg_wrsp_if.src wrsp,

    // dram channel scheduler
    glg_dreq_if.client dram,

    output event_t evt,
    output logic   init_done
);

  localparam int RSP_DEPTH = DIRECT_SLOTS;
  localparam int QCOUNT_W = $clog2(QUAD_DEPTH + 1);

  // way classes, registered from the active mode
  logic [WAYS-1:0] cache_ways;
  logic [WAYS-1:0] cpu_ways;
  logic [WAYS-1:0] acc_ways;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cache_ways <= '0;
      cpu_ways   <= '0;
      acc_ways   <= '0;
    end else begin
      for (int w = 0; w < WAYS; w++) begin
        cache_ways[w] <= 5'(w) >= cfg.part[PART].split;
      end
      cpu_ways <= cfg.part[PART].cpu_mask & cache_ways;
      acc_ways <= cfg.part[PART].acc_mask & cache_ways;
    end
  end

  // tag pipeline
  logic look_valid;
  logic look_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // the lane's partition mapping fields are not needed past the crossbar
  sreq_t look_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LINE_W-1:0] look_line;
  logic [SEC_W-1:0] look_sector;
  logic look_hit;
  logic [WAY_W-1:0] look_way;
  set_t look_set;
  logic advance;
  logic tag_update;
  set_t tag_update_set;
  logic retire_valid;
  logic [SET_W-1:0] retire_set;
  logic [WAY_W-1:0] retire_way;
  logic [LINE_SECTORS-1:0] retire_sv;
  logic [LINE_SECTORS-1:0] retire_sd;
  logic retire_ready;
  logic retire_done;

  glg_tag u_tag (
      .clk(clk),
      .rst_n(rst_n),
      .lane(lane),
      .look_valid(look_valid),
      .look_ready(look_ready),
      .look_req(look_req),
      .look_line(look_line),
      .look_sector(look_sector),
      .look_hit(look_hit),
      .look_way(look_way),
      .look_set(look_set),
      .advance(advance),
      .update(tag_update),
      .update_set(tag_update_set),
      .retire_valid(retire_valid),
      .retire_set(retire_set),
      .retire_way(retire_way),
      .retire_sv(retire_sv),
      .retire_sd(retire_sd),
      .retire_ready(retire_ready),
      .retire_done(retire_done),
      .init_done(init_done)
  );

  // miss entries
  logic match;
  logic [MSHR_W-1:0] match_idx;
  logic match_busy;
  logic match_full;
  logic match_need_fetch;
  logic match_has_way;
  logic [WAYS-1:0] way_owned;
  logic free_avail;
  logic [MSHR_W-1:0] free_idx;
  logic do_open;
  logic do_join;
  logic do_fetch;
  logic open_way;
  logic [WAY_W-1:0] open_way_idx;
  target_t target;
  logic fill_valid;
  logic [MSHR_W-1:0] fill_entry;
  logic [SEC_W-1:0] fill_sector;
  fill_sector_t fill_data;
  logic [LINE_W-1:0] fill_line;
  logic eng_rd_push;
  rrsp_t eng_rd_rsp;
  logic eng_rd_ok;
  logic eng_wr_push;
  wrsp_t eng_wr_rsp;
  logic eng_wr_ok;
  logic drain_valid;
  dreq_t drain_req;
  logic drain_ready;
  logic fill_out_valid;
  sreq_t fill_out_req;
  logic fill_out_ready;

  assign target.port = look_req.port;
  assign target.tag = look_req.tag;
  assign target.kind = look_req.kind;
  assign target.amo = look_req.amo;
  assign target.amo_dword = look_req.amo_dword;
  assign target.sector = look_sector;
  assign target.strb = look_req.strb;
  assign target.data = look_req.data;

  glg_mshr u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .look_line(look_line),
      .look_sector(look_sector),
      .match(match),
      .match_idx(match_idx),
      .match_busy(match_busy),
      .match_full(match_full),
      .match_need_fetch(match_need_fetch),
      .match_has_way(match_has_way),
      .way_owned(way_owned),
      .free_avail(free_avail),
      .free_idx(free_idx),
      .open(do_open),
      .join_entry(do_join),
      .fetch(do_fetch),
      .open_way(open_way),
      .open_way_idx(open_way_idx),
      .target(target),
      .fill_valid(fill_valid),
      .fill_entry(fill_entry),
      .fill_sector(fill_sector),
      .fill_data(fill_data),
      .fill_line(fill_line),
      .rd_push(eng_rd_push),
      .rd_rsp(eng_rd_rsp),
      .rd_ok(eng_rd_ok),
      .wr_push(eng_wr_push),
      .wr_rsp(eng_wr_rsp),
      .wr_ok(eng_wr_ok),
      .drain_valid(drain_valid),
      .drain_req(drain_req),
      .drain_ready(drain_ready),
      .fill_out_valid(fill_out_valid),
      .fill_out_req(fill_out_req),
      .fill_out_ready(fill_out_ready),
      .retire_valid(retire_valid),
      .retire_set(retire_set),
      .retire_way(retire_way),
      .retire_sv(retire_sv),
      .retire_sd(retire_sd),
      .retire_ready(retire_ready),
      .retire_done(retire_done)
  );

  // write-back buffer
  logic wb_alloc;
  logic wb_free;
  logic [WB_W-1:0] wb_idx;
  logic wb_pending;
  logic wb_valid;
  dreq_t wb_req;
  logic wb_ready;

  // replacement
  logic [SET_W-1:0] set_idx;
  logic [QUAD_W-1:0] look_quad;
  logic [WAYS-1:0] class_ways;
  logic [WAY_W-1:0] victim;
  logic victim_valid;
  logic [LINE_TAG_W-1:0] victim_line;
  logic [LINE_SECTORS-1:0] victim_sd;
  logic touch;
  logic [WAY_W-1:0] touch_way;
  repl_t next_repl;

  assign set_idx = look_line[SET_W-1:0];
  assign look_quad = look_sector ^ set_idx[QUAD_W-1:0];
  assign class_ways = look_req.accel ? acc_ways : cpu_ways;
  assign victim_valid = look_set.way[victim].valid;
  assign victim_line = look_set.way[victim].tag;
  assign victim_sd = look_set.way[victim].sd;

  glg_tag_repl u_repl (
      .state(look_set.repl),
      .accel(look_req.accel),
      .candidates(class_ways),
      .victim(victim),
      .touch(touch),
      .touch_way(touch_way),
      .next_state(next_repl)
  );

  // quadrant queues
  logic [QUADS-1:0] quad_push;
  sreq_t [QUADS-1:0] quad_in;
  logic [QUADS-1:0] quad_full;
  logic [QUADS-1:0] quad_empty;
  logic [QUADS-1:0] quad_pop;
  sreq_t [QUADS-1:0] quad_head;
  logic [QUADS-1:0] look_push;
  sreq_t hit_req;
  sreq_t [QUADS-1:0] victim_req;

  // lookup decision
  logic act;
  logic is_read;
  logic is_atomic;
  logic sector_hit;
  logic can_alloc;
  logic wants_entry;
  logic victim_dirty;
  logic victim_room;
  logic victim_ok;
  logic dram_space;
  logic slot_avail;
  logic rd_reserve_ok;
  logic wr_reserve_ok;
  logic act_hit;
  logic act_join;
  logic act_sector_miss;
  logic act_line_miss;
  logic act_noalloc;
  logic act_direct;
  logic ok_hit;
  logic ok_join;
  logic ok_open;
  logic ok_line_miss;
  logic ok_read;
  logic ok_write;
  logic do_hit;
  logic do_line_miss;
  logic do_read;
  logic do_write;

  assign act = look_valid && look_ready;
  assign is_read = look_req.kind == REQ_READ;
  assign is_atomic = look_req.kind == REQ_ATOMIC;
  assign sector_hit = look_hit && look_set.way[look_way].sv[look_sector];
  assign can_alloc = look_req.alloc && class_ways != '0;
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
      end else if (look_hit) begin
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

  always_comb begin
    victim_room = 1'b1;
    for (int s = 0; s < LINE_SECTORS; s++) begin
      if (victim_sd[s] && quad_full[SEC_W'(s)^set_idx[QUAD_W-1:0]]) begin
        victim_room = 1'b0;
      end
    end
  end

  assign victim_dirty = victim_valid && victim_sd != '0;
  assign victim_ok = !way_owned[victim] && (!victim_dirty || (wb_free && victim_room));

  assign ok_hit = !quad_full[look_quad];
  assign ok_join = !match_full && (!match_need_fetch || dram_space);
  assign ok_open = free_avail && dram_space;
  assign ok_line_miss = ok_open && victim_ok;
  assign ok_read = dram_space && slot_avail && rd_reserve_ok;
  assign ok_write = dram_space && wr_reserve_ok;

  assign do_hit = act_hit && ok_hit;
  assign do_join = act_join && ok_join;
  assign do_line_miss = act_line_miss && ok_line_miss;
  assign do_open = ((act_sector_miss || act_noalloc) && ok_open) || do_line_miss;
  assign do_fetch = do_open || (do_join && match_need_fetch);
  assign do_read = act_direct && is_read && ok_read;
  assign do_write = act_direct && !is_read && ok_write;
  assign open_way = act_sector_miss || act_line_miss;
  assign open_way_idx = act_line_miss ? victim : look_way;
  assign advance = do_hit || do_join || do_open || do_read || do_write;

  // tag and replacement update
  assign touch = look_hit || act_line_miss;
  assign touch_way = look_hit ? look_way : victim;
  assign tag_update = advance && touch;

  always_comb begin
    tag_update_set = look_set;
    tag_update_set.repl = next_repl;
    if (act_hit && !is_read) begin
      tag_update_set.way[look_way].sd[look_sector] = 1'b1;
    end
    if (act_line_miss) begin
      tag_update_set.way[victim].valid = 1'b1;
      tag_update_set.way[victim].tag = look_line[LINE_W-1:SET_W];
      tag_update_set.way[victim].sv = '0;
      tag_update_set.way[victim].sd = '0;
    end
  end

  // hits and victim reads join the quadrant queues from the lookup
  assign wb_alloc = do_line_miss && victim_dirty;

  always_comb begin
    hit_req = look_req;
    hit_req.internal = 1'b0;
    hit_req.poison = 1'b0;
    hit_req.quad = look_quad;
    hit_req.row = {look_way, set_idx};
    for (int q = 0; q < QUADS; q++) begin
      victim_req[q] = '0;
      victim_req[q].internal = 1'b1;
      victim_req[q].kind = REQ_READ;
      victim_req[q].dram = 1'b1;
      victim_req[q].quad = QUAD_W'(q);
      victim_req[q].row = {victim, set_idx};
      victim_req[q].tag = TAG_W'({wb_idx, SEC_W'(q) ^ set_idx[QUAD_W-1:0]});
      victim_req[q].dsec = {victim_line, set_idx, SEC_W'(q) ^ set_idx[QUAD_W-1:0]};
      look_push[q] = (do_hit && look_quad == QUAD_W'(q))
                  || (wb_alloc && victim_sd[SEC_W'(q)^set_idx[QUAD_W-1:0]]);
    end
  end

  assign fill_out_ready = !quad_full[fill_out_req.quad] && !look_push[fill_out_req.quad];

  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    /* verilator lint_off UNUSEDSIGNAL */
    // fullness alone gates the pushes
    logic [QCOUNT_W-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign quad_push[q] = look_push[q]
                       || (fill_out_valid && fill_out_ready && fill_out_req.quad == QUAD_W'(q));
    assign quad_in[q] = look_push[q] ? (do_hit ? hit_req : victim_req[q]) : fill_out_req;

    glg_fifo #(
        .WIDTH($bits(sreq_t)),
        .DEPTH(QUAD_DEPTH)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push(quad_push[q]),
        .push_data(quad_in[q]),
        .full(quad_full[q]),
        .pop(quad_pop[q]),
        .pop_data(quad_head[q]),
        .empty(quad_empty[q]),
        .count(count)
    );

    assign bank_req[q].valid = !quad_empty[q];
    assign bank_req[q].req = quad_head[q];
    assign quad_pop[q] = bank_req[q].ready;
  end

  glg_mshr_wb u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(wb_alloc),
      .alloc_line({victim_line, set_idx}),
      .alloc_need(victim_sd),
      .free_avail(wb_free),
      .free_idx(wb_idx),
      .look_line(look_line),
      .look_sector(look_sector),
      .pending(wb_pending),
      .rd_valid(int_rd_valid),
      .rd(int_rd),
      .out_valid(wb_valid),
      .out_req(wb_req),
      .out_ready(wb_ready)
  );

  // dram side
  logic dram_push;
  cache_dreq_t dram_push_req;
  logic dir_rd_push;
  rrsp_t dir_rd_rsp;
  logic dir_wr_push;
  wrsp_t dir_wr_rsp;
  logic err_valid;
  logic [ADDR_W-1:0] err_addr;

  assign dram_push = do_fetch || do_read || do_write;

  always_comb begin
    dram_push_req.port = look_req.port;
    dram_push_req.ptag = look_req.tag;
    dram_push_req.dreq.write = do_write;
    dram_push_req.dreq.dsec = look_req.dsec;
    dram_push_req.dreq.tag = {1'b1, do_open ? free_idx : match_idx, look_sector};
    dram_push_req.dreq.mask = do_write ? look_req.strb : '1;
    dram_push_req.dreq.poison = 1'b0;
    dram_push_req.dreq.data = look_req.data;
  end

  glg_cache_dram #(
      .PART(PART)
  ) u_dram (
      .clk(clk),
      .rst_n(rst_n),
      .push(dram_push),
      .push_direct_read(do_read),
      .push_req(dram_push_req),
      .space(dram_space),
      .slot_avail(slot_avail),
      .eng_valid(drain_valid),
      .eng_req(drain_req),
      .eng_ready(drain_ready),
      .wr_hold(eng_wr_push),
      .wb_valid(wb_valid),
      .wb_req(wb_req),
      .wb_ready(wb_ready),
      .dram(dram),
      .rd_push(dir_rd_push),
      .rd_rsp(dir_rd_rsp),
      .wr_push(dir_wr_push),
      .wr_rsp(dir_wr_rsp),
      .fill_valid(fill_valid),
      .fill_entry(fill_entry),
      .fill_sector(fill_sector),
      .fill_data(fill_data),
      .fill_line(fill_line),
      .err_valid(err_valid),
      .err_addr(err_addr)
  );

  // response queues toward the ports
  glg_cache_rspq #(
      .WIDTH($bits(rrsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rrsp (
      .clk(clk),
      .rst_n(rst_n),
      .reserve(do_read),
      .reserve_ok(rd_reserve_ok),
      .dram_push(dir_rd_push),
      .dram_data(dir_rd_rsp),
      .eng_push(eng_rd_push),
      .eng_data(eng_rd_rsp),
      .eng_ok(eng_rd_ok),
      .out_valid(rrsp.valid),
      .out_data(rrsp.rsp),
      .out_ready(rrsp.ready)
  );

  glg_cache_rspq #(
      .WIDTH($bits(wrsp_t)),
      .DEPTH(RSP_DEPTH),
      .ENGINE_FIRST(1'b1)
  ) u_wrsp (
      .clk(clk),
      .rst_n(rst_n),
      .reserve(do_write),
      .reserve_ok(wr_reserve_ok),
      .dram_push(dir_wr_push),
      .dram_data(dir_wr_rsp),
      .eng_push(eng_wr_push),
      .eng_data(eng_wr_rsp),
      .eng_ok(eng_wr_ok),
      .out_valid(wrsp.valid),
      .out_data(wrsp.rsp),
      .out_ready(wrsp.ready)
  );

  always_comb begin
    evt = '0;
    evt.dram_err = err_valid;
    evt.addr = err_addr;
  end

endmodule
