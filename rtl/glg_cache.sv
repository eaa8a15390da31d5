module glg_cache
  import glg_pkg::*;
  import glg_cache_pkg::*;
#(
    parameter int PART = 0,
    parameter int SLICE = 0,
    parameter int QUAD_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    glg_cfg_if.unit cfg,
    input logic frame_start,

    // dram-space lane of the slice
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

    // ways of the slice's accesses held in the quadrant arbiters
    input logic [WAYS-1:0] held_ways,

    // responses served from the dram side
    glg_rrsp_if.src rrsp,
    glg_wrsp_if.src wrsp,

    // dram channel scheduler
    glg_dreq_if.client dram,

    // hand-over of ways between cache and scratchpad, ended by both slices together
    output logic [WAYS-1:0] handover_ways,
    input logic drain_busy,
    output logic handover_busy,
    output logic handover_done,
    output logic walk_idle,
    input logic other_walk_idle,

    // ratio controller of the partition
    input  ratio_e ratio,
    output logic   ratio_lookup,
    output logic   ratio_miss,

    output event_t evt,
    output logic   init_done
);

  localparam int RRSP_DEPTH = DIRECT_SLOTS;

  // direct writes are answered as the scheduler takes them, and hold their credits briefly
  localparam int WRSP_DEPTH = 16;
  localparam int CHAN = PART * SLICES + SLICE;

  // tag pipeline
  logic walk_valid;
  logic [SLICE_SET_W-1:0] walk_set;
  logic [WAY_W-1:0] walk_way;
  logic walk_ready;
  logic walk_in_tag;
  logic [LINE_W-1:0] r_line;
  logic move;
  logic c_valid;
  logic c_walk;
  logic [WAY_W-1:0] c_walk_way;
  sreq_t c_req;
  logic [LINE_W-1:0] c_line;
  logic [SEC_W-1:0] c_sector;
  set_t c_set;
  logic c_hit;
  logic [WAYS-1:0] c_hit_way;
  logic [WAY_W-1:0] c_way;
  logic advance;
  logic c_write;
  set_t c_new_set;

  glg_tag u_tag (
      .clk(clk),
      .rst_n(rst_n),
      .lane(lane),
      .walk_valid(walk_valid),
      .walk_set(walk_set),
      .walk_way(walk_way),
      .walk_ready(walk_ready),
      .walk_busy(walk_in_tag),
      .r_line(r_line),
      .move(move),
      .c_valid(c_valid),
      .c_walk(c_walk),
      .c_walk_way(c_walk_way),
      .c_req(c_req),
      .c_line(c_line),
      .c_sector(c_sector),
      .c_set(c_set),
      .c_hit(c_hit),
      .c_hit_way(c_hit_way),
      .c_way(c_way),
      .c_advance(advance),
      .c_write(c_write),
      .c_new_set(c_new_set),
      .init_done(init_done)
  );

  // mode and hand-over
  logic [WAYS-1:0] cpu_ways;
  logic [WAYS-1:0] acc_ways;
  logic [WAYS-1:0] walk_ways;
  logic walk_queued;
  logic wb_walk_busy;
  logic w_valid;
  logic w_walk;

  glg_cache_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .frame_start(frame_start),
      .cfg_split(cfg.part[PART].split),
      .cfg_cpu(cfg.part[PART].cpu_mask),
      .cfg_acc(cfg.part[PART].acc_mask),
      .cfg_ratio_en(cfg.part[PART].ratio_en),
      .ratio(ratio),
      .step_valid(walk_valid),
      .step_set(walk_set),
      .step_way(walk_way),
      .step_ready(walk_ready),
      .steps_in_pipe(walk_in_tag || (w_valid && w_walk)),
      .writebacks_busy(wb_walk_busy),
      .accesses_queued(walk_queued),
      .idle(walk_idle),
      .other_idle(other_walk_idle),
      .cpu_ways(cpu_ways),
      .acc_ways(acc_ways),
      .walk_ways(walk_ways),
      .handover_ways(handover_ways),
      .drain_busy(drain_busy),
      .busy(handover_busy),
      .done(handover_done)
  );

  // miss entries, matched in the read stage and viewed in the compare stage
  logic match;
  logic [MSHR_W-1:0] match_idx;
  logic match_busy;
  logic match_full;
  logic match_need_fetch;
  logic match_has_way;
  logic [LINE_SECTORS-1:0] match_fetch;
  logic [WAYS-1:0] way_owned;
  logic free_avail;
  logic [MSHR_W-1:0] free_idx;
  logic can_alloc;
  logic w_open;
  logic w_join;
  logic w_fetch;
  logic [MSHR_W-1:0] w_entry;
  logic [LINE_W-1:0] w_line;
  logic [SEC_W-1:0] w_sector;
  logic w_open_way;
  logic [WAY_W-1:0] w_way;
  sreq_t w_req;
  target_t target;
  logic fill_valid;
  logic [MSHR_W-1:0] fill_entry;
  logic [SEC_W-1:0] fill_sector;
  fill_sector_t fill_data;
  logic [LINE_W-1:0] fill_line;
  logic engine_rd_push;
  rrsp_t engine_rd_rsp;
  logic engine_rd_ok;
  logic engine_wr_push;
  wrsp_t engine_wr_rsp;
  logic engine_wr_ok;
  logic drain_valid;
  dreq_t drain_req;
  logic drain_ready;
  logic fill_out_valid;
  sreq_t fill_out_req;
  logic fill_out_ready;

  assign target.port = w_req.port;
  assign target.tag = w_req.tag;
  assign target.kind = w_req.kind;
  assign target.amo = w_req.amo;
  assign target.amo_dword = w_req.amo_dword;
  assign target.sector = w_sector;
  assign target.strb = w_req.strb;
  assign target.data = w_req.data;

  glg_mshr #(
      .SLICE(SLICE)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .r_line(r_line),
      .move(move),
      .c_valid(c_valid),
      .c_walk(c_walk),
      .c_can_alloc(can_alloc),
      .c_line(c_line),
      .c_sector(c_sector),
      .match(match),
      .match_idx(match_idx),
      .match_busy(match_busy),
      .match_full(match_full),
      .match_need_fetch(match_need_fetch),
      .match_has_way(match_has_way),
      .match_fetch(match_fetch),
      .way_owned(way_owned),
      .free_avail(free_avail),
      .free_idx(free_idx),
      .open(w_open),
      .join_entry(w_join),
      .fetch(w_fetch),
      .cmd_idx(w_entry),
      .cmd_line(w_line),
      .cmd_sector(w_sector),
      .open_way(w_open_way),
      .open_way_idx(w_way),
      .target(target),
      .fill_valid(fill_valid),
      .fill_entry(fill_entry),
      .fill_sector(fill_sector),
      .fill_data(fill_data),
      .fill_line(fill_line),
      .rd_push(engine_rd_push),
      .rd_rsp(engine_rd_rsp),
      .rd_ok(engine_rd_ok),
      .wr_push(engine_wr_push),
      .wr_rsp(engine_wr_rsp),
      .wr_ok(engine_wr_ok),
      .drain_valid(drain_valid),
      .drain_req(drain_req),
      .drain_ready(drain_ready),
      .fill_out_valid(fill_out_valid),
      .fill_out_req(fill_out_req),
      .fill_out_ready(fill_out_ready)
  );

  // replacement
  logic [SLICE_SET_W-1:0] set_idx;
  logic [QUAD_W-1:0] c_quad;
  logic [WAYS-1:0] class_ways;
  logic [WAYS-1:0] victim;
  logic [WAY_W-1:0] victim_idx;
  logic touch;
  logic [WAYS-1:0] touch_way;
  repl_t next_repl;

  assign set_idx = c_line[SLICE_SET_W-1:0];
  assign c_quad = c_sector ^ set_idx[QUAD_W-1:0];
  assign class_ways = c_req.accel ? acc_ways : cpu_ways;

  // victim and evicted line
  logic [WAY_W-1:0] evict_idx;
  logic evict_valid;
  logic [LINE_TAG_W-1:0] evict_tag;
  logic [LINE_SECTORS-1:0] evict_sector_dirty;
  logic evict_owned;
  logic sector_valid;

  glg_cache_victim u_victim (
      .c_set(c_set),
      .c_sector(c_sector),
      .c_hit_way(c_hit_way),
      .c_walk(c_walk),
      .c_walk_way(c_walk_way),
      .accel(c_req.accel),
      .class_ways(class_ways),
      .way_owned(way_owned),
      .touch(touch),
      .touch_way(touch_way),
      .next_repl(next_repl),
      .victim(victim),
      .victim_idx(victim_idx),
      .sector_valid(sector_valid),
      .evict_idx(evict_idx),
      .evict_valid(evict_valid),
      .evict_tag(evict_tag),
      .evict_sector_dirty(evict_sector_dirty),
      .evict_owned(evict_owned)
  );

  // quadrant queues
  logic hit_room;
  logic evict_room;
  logic [QUADS-1:0] bank_valid;
  sreq_t [QUADS-1:0] bank_out;
  logic [QUADS-1:0] bank_ready;

  // compare stage decision
  logic wb_free;
  logic [WB_W-1:0] wb_idx;
  logic wb_pending;
  logic dram_space;
  logic slot_avail;
  logic rd_reserve_ok;
  logic wr_reserve_ok;
  logic act;
  logic is_read;
  logic act_hit;
  logic act_join;
  logic act_sector_miss;
  logic act_line_miss;
  logic do_hit;
  logic do_join;
  logic do_open;
  logic do_line_miss;
  logic do_fetch;
  logic do_read;
  logic do_write;
  logic do_walk;
  logic do_evict;

  glg_cache_decide u_decide (
      .c_valid(c_valid),
      .c_walk(c_walk),
      .req_kind(c_req.kind),
      .req_alloc(c_req.alloc),
      .c_sector(c_sector),
      .c_hit(c_hit),
      .sector_valid(sector_valid),
      .class_ways(class_ways),
      .match(match),
      .match_busy(match_busy),
      .match_full(match_full),
      .match_need_fetch(match_need_fetch),
      .match_has_way(match_has_way),
      .match_fetch(match_fetch),
      .free_avail(free_avail),
      .evict_valid(evict_valid),
      .evict_sector_dirty(evict_sector_dirty),
      .evict_owned(evict_owned),
      .wb_pending(wb_pending),
      .wb_free(wb_free),
      .evict_room(evict_room),
      .hit_room(hit_room),
      .dram_space(dram_space),
      .slot_avail(slot_avail),
      .rd_reserve_ok(rd_reserve_ok),
      .wr_reserve_ok(wr_reserve_ok),
      .act(act),
      .is_read(is_read),
      .can_alloc(can_alloc),
      .act_hit(act_hit),
      .act_join(act_join),
      .act_sector_miss(act_sector_miss),
      .act_line_miss(act_line_miss),
      .do_hit(do_hit),
      .do_join(do_join),
      .do_open(do_open),
      .do_line_miss(do_line_miss),
      .do_fetch(do_fetch),
      .do_read(do_read),
      .do_write(do_write),
      .do_walk(do_walk),
      .do_evict(do_evict),
      .advance(advance)
  );

  // ratio controller input: a lookup misses unless its sector is valid or already fetched.
  // Both flags are registered here because they settle at the end of the compare stage,
  // which leaves the controller's counters no time in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ratio_lookup <= 1'b0;
    end else begin
      ratio_lookup <= advance && act && c_req.accel;
    end
  end

  always_ff @(posedge clk) begin
    ratio_miss <= !(act_hit || (act_join && !match_need_fetch && match_has_way));
  end

  // tag row for the write stage: valid bits at allocation, dirty bits at the lookup
  assign touch = act && (c_hit || act_line_miss);
  assign touch_way = c_hit ? c_hit_way : victim;
  assign c_write = advance && (touch || c_walk);

  always_comb begin
    c_new_set = c_set;
    c_new_set.repl = next_repl;
    if (c_walk) begin
      c_new_set.repl = c_set.repl;
      c_new_set.way[c_walk_way] = '0;
    end
    if (act_line_miss) begin
      c_new_set.way[victim_idx].valid = 1'b1;
      c_new_set.way[victim_idx].tag = c_line[LINE_W-1:SLICE_SET_W];
      c_new_set.way[victim_idx].sector_valid = '0;
      c_new_set.way[victim_idx].sector_dirty = '0;
    end
    if (act_line_miss || act_sector_miss || (act_join && match_has_way)) begin
      c_new_set.way[act_line_miss?victim_idx : c_way].sector_valid[c_sector] = 1'b1;
    end
    if ((act_hit || act_line_miss || act_sector_miss || (act_join && match_has_way))
        && !is_read) begin
      c_new_set.way[act_line_miss?victim_idx : c_way].sector_dirty[c_sector] = 1'b1;
    end
  end

  // write stage
  logic w_hit;
  logic w_read;
  logic w_write_direct;
  logic w_evict;
  logic [WB_W-1:0] w_wb_idx;
  logic [LINE_TAG_W-1:0] w_evict_tag;
  logic [LINE_SECTORS-1:0] w_evict_sector_dirty;
  logic [WAY_W-1:0] w_evict_idx;
  logic [QUAD_W-1:0] w_quad;
  logic [SLICE_SET_W-1:0] w_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
      w_walk <= 1'b0;
      w_hit <= 1'b0;
      w_open <= 1'b0;
      w_join <= 1'b0;
      w_fetch <= 1'b0;
      w_read <= 1'b0;
      w_write_direct <= 1'b0;
      w_evict <= 1'b0;
    end else begin
      w_valid <= advance;
      w_walk <= do_walk;
      w_hit <= do_hit;
      w_open <= do_open;
      w_join <= do_join;
      w_fetch <= do_fetch;
      w_read <= do_read;
      w_write_direct <= do_write;
      w_evict <= do_evict;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      w_req <= c_req;
      w_line <= c_line;
      w_sector <= c_sector;
      w_set <= set_idx;
      w_quad <= c_quad;
      w_entry <= do_open ? free_idx : match_idx;
      w_open_way <= act_sector_miss || act_line_miss;
      w_way <= act_line_miss ? victim_idx : c_way;
      w_wb_idx <= wb_idx;
      w_evict_idx <= evict_idx;
      w_evict_tag <= evict_tag;
      w_evict_sector_dirty <= evict_sector_dirty;
    end
  end

  glg_cache_quad #(
      .SLICE(SLICE),
      .QUAD_DEPTH(QUAD_DEPTH)
  ) u_quad (
      .clk(clk),
      .rst_n(rst_n),
      .c_quad(c_quad),
      .c_set_quad(set_idx[QUAD_W-1:0]),
      .c_evict_sector_dirty(evict_sector_dirty),
      .hit_room(hit_room),
      .evict_room(evict_room),
      .w_hit(w_hit),
      .w_evict(w_evict),
      .w_req(w_req),
      .w_quad(w_quad),
      .w_set(w_set),
      .w_way(w_way),
      .w_wb_idx(w_wb_idx),
      .w_evict_idx(w_evict_idx),
      .w_evict_tag(w_evict_tag),
      .w_evict_sector_dirty(w_evict_sector_dirty),
      .fill_valid(fill_out_valid),
      .fill_req(fill_out_req),
      .fill_ready(fill_out_ready),
      .out_valid(bank_valid),
      .out_req(bank_out),
      .out_ready(bank_ready),
      .walk_ways(walk_ways),
      .held_ways(held_ways),
      .walk_queued(walk_queued)
  );

  for (genvar q = 0; q < QUADS; q++) begin : g_bank
    assign bank_req[q].valid = bank_valid[q];
    assign bank_req[q].req = bank_out[q];
    assign bank_ready[q] = bank_req[q].ready;
  end

  logic  wb_valid;
  dreq_t wb_req;
  logic  wb_ready;

  glg_mshr_wb u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(w_evict),
      .alloc_idx(w_wb_idx),
      .alloc_line({w_evict_tag, w_set}),
      .alloc_need(w_evict_sector_dirty),
      .alloc_walk(w_walk),
      .free_avail(wb_free),
      .free_idx(wb_idx),
      .look_line(c_line),
      .look_sector(c_sector),
      .pending(wb_pending),
      .walk_busy(wb_walk_busy),
      .rd_valid(int_rd_valid),
      .rd(int_rd),
      .out_valid(wb_valid),
      .out_req(wb_req),
      .out_ready(wb_ready)
  );

  // dram side
  logic dram_push;
  cache_dreq_t dram_push_req;
  logic direct_rd_push;
  rrsp_t direct_rd_rsp;
  logic direct_wr_push;
  wrsp_t direct_wr_rsp;
  logic err_valid;
  logic [ADDR_W-1:0] err_addr;

  assign dram_push = w_fetch || w_read || w_write_direct;

  always_comb begin
    dram_push_req.port = w_req.port;
    dram_push_req.port_tag = w_req.tag;
    dram_push_req.dreq.write = w_write_direct;
    dram_push_req.dreq.dsec = w_req.dsec;
    dram_push_req.dreq.tag = {1'b1, w_entry, w_sector};
    dram_push_req.dreq.mask = w_write_direct ? w_req.strb : '1;
    dram_push_req.dreq.poison = '0;
    dram_push_req.dreq.data = w_req.data;
  end

  glg_cache_dram #(
      .CHAN(CHAN)
  ) u_dram (
      .clk(clk),
      .rst_n(rst_n),
      .push(dram_push),
      .push_direct_read(w_read),
      .push_req(dram_push_req),
      .space(dram_space),
      .slot_avail(slot_avail),
      .drain_valid(drain_valid),
      .drain_req(drain_req),
      .drain_ready(drain_ready),
      .wr_hold(engine_wr_push),
      .wb_valid(wb_valid),
      .wb_req(wb_req),
      .wb_ready(wb_ready),
      .dram(dram),
      .rd_push(direct_rd_push),
      .rd_rsp(direct_rd_rsp),
      .wr_push(direct_wr_push),
      .wr_rsp(direct_wr_rsp),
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
      .WIDTH  ($bits(rrsp_t)),
      .DEPTH  (RRSP_DEPTH),
      .USE_RAM(1'b1)
  ) u_rrsp (
      .clk(clk),
      .rst_n(rst_n),
      .reserve(w_read),
      .reserve_ok(rd_reserve_ok),
      .dram_push(direct_rd_push),
      .dram_data(direct_rd_rsp),
      .engine_push(engine_rd_push),
      .engine_data(engine_rd_rsp),
      .engine_ok(engine_rd_ok),
      .out_valid(rrsp.valid),
      .out_data(rrsp.rsp),
      .out_ready(rrsp.ready)
  );

  glg_cache_rspq #(
      .WIDTH($bits(wrsp_t)),
      .DEPTH(WRSP_DEPTH),
      .ENGINE_FIRST(1'b1)
  ) u_wrsp (
      .clk(clk),
      .rst_n(rst_n),
      .reserve(w_write_direct),
      .reserve_ok(wr_reserve_ok),
      .dram_push(direct_wr_push),
      .dram_data(direct_wr_rsp),
      .engine_push(engine_wr_push),
      .engine_data(engine_wr_rsp),
      .engine_ok(engine_wr_ok),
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
