module glg_cache_chk
  import glg_pkg::*;
  import glg_cache_pkg::*;
#(
    parameter int SLICE = 0,
    parameter int QUAD_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic frame_start,
    input logic [SPLIT_W-1:0] cfg_split,
    input logic [SPLIT_W-1:0] req_split,
    input logic [SPLIT_W-1:0] eff_split,
    input logic walk_busy,
    input logic walk_loaded,
    input logic rrsp_push,
    input logic rrsp_full,
    input logic rrsp_valid,
    input logic rrsp_ready,
    input rrsp_t rrsp,
    input logic rrsp_ram_read,
    input logic wrsp_push,
    input logic wrsp_full,
    input logic wrsp_valid,
    input logic wrsp_ready,
    input wrsp_t wrsp,
    input logic dram_push,
    input logic dram_space,
    input logic direct_read,
    input logic slot_avail,
    input logic dram_rd_push,
    input logic [HALVES-1:0] dram_rd_poison,
    input logic [DATA_W-1:0] dram_rd_data,
    input logic dram_rd_slot_busy,
    input logic [QUADS-1:0] quad_push,
    input logic [QUADS-1:0] quad_full,
    input logic [QUADS-1:0] bank_valid,
    input logic [QUADS-1:0] bank_ready,
    input logic wb_alloc,
    input logic wb_free,
    input logic [QUADS-1:0] wb_rd_valid,
    input bank_rd_t [QUADS-1:0] wb_rd,
    input logic [WBS-1:0][LINE_W-1:0] wb_line,
    input logic wb_out_valid,
    input logic wb_out_ready,
    input dreq_t wb_out_req,
    input logic evict,
    input logic evict_owned,
    input logic walk_step,
    input logic [WAYS-1:0] victim,
    input logic [WAYS-1:0] class_ways,
    input logic line_miss,
    input logic evict_valid,
    input logic walk_idle,
    input logic other_walk_idle,
    input logic handover_done,
    input sreq_t [QUADS-1:0] bank_out,
    input logic [QUADS-1:0][$clog2(QUAD_DEPTH+1)-1:0] quad_count,
    input logic [WAYS-1:0][$clog2(QUADS*QUAD_DEPTH+1)-1:0] way_queued,
    input logic queue_holds_end,
    input logic [WAYS-1:0] held_ways,
    input logic [WAYS-1:0] cpu_ways,
    input logic [WAYS-1:0] acc_ways,
    input logic [WAYS-1:0] walk_ways,
    input logic advance
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A $past value in the first cycle after a reset of one cycle still comes from before the
  // reset, so the properties that sample the cycle before are off in that cycle.
  logic past_rst_n;

  always_ff @(posedge clk) begin
    past_rst_n <= rst_n;
  end

  // response queues and the dram side
  rrsp_room :
  assert property (rrsp_push |-> !rrsp_full);

  wrsp_room :
  assert property (wrsp_push |-> !wrsp_full);

  rrsp_held :
  assert property (rrsp_valid && !rrsp_ready |=> rrsp_valid && $stable(rrsp));

  wrsp_held :
  assert property (wrsp_valid && !wrsp_ready |=> wrsp_valid && $stable(wrsp));

  dram_queue_room :
  assert property (dram_push |-> dram_space);

  direct_slot_free :
  assert property (dram_push && direct_read |-> slot_avail);

  direct_response_expected :
  assert property (dram_rd_push |-> dram_rd_slot_busy);

  // a dram read error zeroes the data of its own half only
  logic [HALVES-1:0] dram_rd_half_data;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    assign dram_rd_half_data[h] = dram_rd_data[h*8*HALF_BYTES+:8*HALF_BYTES] != '0;
  end

  direct_error_half_zero :
  assert property (dram_rd_push |-> (dram_rd_poison & dram_rd_half_data) == '0);

  direct_error_one_half :
  cover property (dram_rd_push && $onehot(dram_rd_poison) && dram_rd_half_data != '0);

  one_half_poisoned :
  cover property (rrsp_valid && rrsp_ready && $onehot(rrsp.poison));

  // split in force: the active split that the ports decode with, the split the cache
  // heads for, and once no hand-over is pending, the split it has
  logic frame_in_pipe;

  assign frame_in_pipe = $past(frame_start) || $past(frame_start, 2);

  split_requested :
  assert property (walk_loaded && !frame_in_pipe |-> req_split == cfg_split);

  split_in_force :
  assert property (walk_loaded && !walk_busy && !frame_start && !frame_in_pipe && !$past(
      frame_start, 3
  ) |-> eff_split == cfg_split);

  frame_start_in_handover :
  cover property (frame_start && walk_busy);

  // every bank access of a slice is to a row of its own sets
  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    quad_room :
    assert property (quad_push[q] |-> !quad_full[q]);

    quad_held :
    assert property (bank_valid[q] && !bank_ready[q] |=> bank_valid[q]);

    row_in_slice :
    assert property (bank_valid[q] |-> bank_out[q].row[SET_W-1-:SLICE_W] == SLICE_W'($unsigned(
        SLICE
    )));
  end

  writeback_room :
  assert property (evict |-> wb_free && advance);

  writeback_taken :
  assert property (evict |=> wb_alloc);

  writeback_held :
  assert property (wb_out_valid && !wb_out_ready |=> wb_out_valid && $stable(wb_out_req));

  victim_not_filling :
  assert property (evict |-> !evict_owned);

  // a line miss takes exactly one way of its class
  victim_in_class :
  assert property (line_miss |-> $onehot(victim) && (victim & ~class_ways) == '0);

  writeback_used :
  cover property (wb_alloc);

  valid_victim :
  cover property (line_miss && evict_valid);

  // a walked way leaves both classes in the next cycle
  walked_not_allocated :
  assert property (disable iff (!rst_n || !past_rst_n) ((cpu_ways | acc_ways) & $past(
      walk_ways
  )) == '0);

  walk_writeback :
  cover property (evict && walk_step);

  // the hand-over ends only once the walks of both slices are done
  handover_after_both_walks :
  assert property (disable iff (!rst_n || !past_rst_n) handover_done |-> $past(
      walk_idle && other_walk_idle
  ));

  // the accesses counted per way are exactly those in the quadrant queues
  logic [$clog2(QUADS*QUAD_DEPTH+1)-1:0] queued_by_quad;
  logic [$clog2(QUADS*QUAD_DEPTH+1)-1:0] queued_by_way;

  always_comb begin
    queued_by_quad = '0;
    queued_by_way  = '0;
    for (int q = 0; q < QUADS; q++) begin
      queued_by_quad += $bits(queued_by_quad)'(quad_count[q]);
    end
    for (int w = 0; w < WAYS; w++) begin
      queued_by_way += way_queued[w];
    end
  end

  queued_ways_counted :
  assert property (queued_by_way == queued_by_quad);

  walk_waits_on_queue :
  cover property (queue_holds_end);

  // no access of a walked way waits in a quadrant queue or an arbiter skid at the end
  logic [WAYS-1:0] queued_ways;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      queued_ways[w] = way_queued[w] != '0;
    end
  end

  walk_ends_without_access :
  assert property (disable iff (!rst_n || !past_rst_n) handover_done |-> $past(
      (walk_ways & (queued_ways | held_ways)) == '0
  ));

  walk_waits_on_skid :
  cover property (walk_busy && (walk_ways & held_ways) != '0 && (walk_ways & queued_ways) == '0);

  walk_ends_first :
  cover property (walk_busy && walk_idle && !other_walk_idle);

  walk_ends_last :
  cover property (walk_busy && !walk_idle && other_walk_idle);

  // the write-back buffer keeps victim data by the quadrant it came from
  logic wb_rd_astray;
  logic [WB_W-1:0] wb_rd_entry;
  logic [QUAD_W-1:0] wb_rd_quad;

  always_comb begin
    wb_rd_astray = 1'b0;
    for (int q = 0; q < QUADS; q++) begin
      wb_rd_entry = wb_rd[q].src.tag[SEC_W+:WB_W];
      wb_rd_quad  = wb_rd[q].src.tag[SEC_W-1:0] ^ wb_line[wb_rd_entry][QUAD_W-1:0];
      if (wb_rd_valid[q] && wb_rd_quad != QUAD_W'($unsigned(q))) begin
        wb_rd_astray = 1'b1;
      end
    end
  end

  wb_sector_from_its_quadrant :
  assert property (!wb_rd_astray);

  rrsp_backlog :
  cover property (rrsp_ram_read);

endmodule

bind glg_cache glg_cache_chk #(
    .SLICE(SLICE),
    .QUAD_DEPTH(QUAD_DEPTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .frame_start(frame_start),
    .cfg_split(cfg.part[PART].split),
    .req_split(u_walk.req_split),
    .eff_split(u_walk.eff_split),
    .walk_busy(handover_busy),
    .walk_loaded(u_walk.loaded),
    .rrsp_push(u_rrsp.dram_push || u_rrsp.engine_push),
    .rrsp_full(u_rrsp.full),
    .rrsp_valid(rrsp.valid),
    .rrsp_ready(rrsp.ready),
    .rrsp(rrsp.rsp),
    .rrsp_ram_read(u_rrsp.g_ram.u_fifo.read_pending),
    .wrsp_push(u_wrsp.dram_push || u_wrsp.engine_push),
    .wrsp_full(u_wrsp.full),
    .wrsp_valid(wrsp.valid),
    .wrsp_ready(wrsp.ready),
    .wrsp(wrsp.rsp),
    .dram_push(dram_push),
    .dram_space(!u_dram.queue_full),
    .direct_read(w_read),
    .slot_avail(u_dram.slot_busy != '1),
    .dram_rd_push(direct_rd_push),
    .dram_rd_poison(direct_rd_rsp.poison),
    .dram_rd_data(direct_rd_rsp.data),
    .dram_rd_slot_busy(u_dram.slot_busy[u_dram.rsp_slot]),
    .quad_push(u_quad.push),
    .quad_full(u_quad.full),
    .bank_valid(bank_valid),
    .bank_ready(bank_ready),
    .wb_alloc(w_evict),
    .wb_free(wb_free),
    .wb_rd_valid(int_rd_valid),
    .wb_rd(int_rd),
    .wb_line(u_wb.line),
    .wb_out_valid(wb_valid),
    .wb_out_ready(wb_ready),
    .wb_out_req(wb_req),
    .evict(do_evict),
    .evict_owned(evict_owned),
    .walk_step(do_walk),
    .victim(victim),
    .class_ways(class_ways),
    .line_miss(do_line_miss),
    .evict_valid(evict_valid),
    .walk_idle(walk_idle),
    .other_walk_idle(other_walk_idle),
    .handover_done(handover_done),
    .bank_out(bank_out),
    .quad_count(u_quad.count),
    .way_queued(u_quad.way_queued),
    .held_ways(held_ways),
    .queue_holds_end(handover_busy && walk_queued && !u_walk.issuing && !walk_in_tag && !wb_walk_busy),
    .cpu_ways(cpu_ways),
    .acc_ways(acc_ways),
    .walk_ways(walk_ways),
    .advance(advance)
);
