module glg_cache_quad
  import glg_pkg::*;
  import glg_cache_pkg::*;
#(
    parameter int SLICE = 0,
    parameter int QUAD_DEPTH = 4,
    localparam int QUEUE_COUNT_W = $clog2(QUAD_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // room checks for the compare stage
    input logic [QUAD_W-1:0] c_quad,
    input logic [QUAD_W-1:0] c_set_quad,
    input logic [LINE_SECTORS-1:0] c_evict_sector_dirty,
    output logic hit_room,
    output logic evict_room,

    // write stage
    input logic w_hit,
    input logic w_evict,
    input sreq_t w_req,
    input logic [QUAD_W-1:0] w_quad,
    input logic [SLICE_SET_W-1:0] w_set,
    input logic [WAY_W-1:0] w_way,
    input logic [WB_W-1:0] w_wb_idx,
    input logic [WAY_W-1:0] w_evict_idx,
    input logic [LINE_TAG_W-1:0] w_evict_tag,
    input logic [LINE_SECTORS-1:0] w_evict_sector_dirty,

    // fill writes from the miss entries
    input  logic  fill_valid,
    input  sreq_t fill_req,
    output logic  fill_ready,

    // toward the quadrant arbiter
    output logic  [QUADS-1:0] out_valid,
    output sreq_t [QUADS-1:0] out_req,
    input  logic  [QUADS-1:0] out_ready,

    // an access to a way of the running walk still waits in a queue or an arbiter skid
    input  logic [WAYS-1:0] walk_ways,
    input  logic [WAYS-1:0] held_ways,
    output logic            walk_queued
);

  // The quadrant takes the row, response address, opcode, strobes and data only, so the
  // address mapping fields are not queued.
  typedef struct packed {
    logic [GRANULES-1:0] poison;
    logic internal;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0] tag;
    req_kind_e kind;
    amo_op_e amo;
    logic amo_dword;
    logic [ROW_W-1:0] row;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } bank_req_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // the mapping fields stay behind
  function automatic bank_req_t to_bank(sreq_t req);
    /* verilator lint_on UNUSEDSIGNAL */
    bank_req_t view;
    view.poison = req.poison;
    view.internal = req.internal;
    view.port = req.port;
    view.tag = req.tag;
    view.kind = req.kind;
    view.amo = req.amo;
    view.amo_dword = req.amo_dword;
    view.row = req.row;
    view.strb = req.strb;
    view.data = req.data;
    return view;
  endfunction

  function automatic sreq_t from_bank(bank_req_t view);
    sreq_t req;
    req = '0;
    req.poison = view.poison;
    req.internal = view.internal;
    req.port = view.port;
    req.tag = view.tag;
    req.kind = view.kind;
    req.amo = view.amo;
    req.amo_dword = view.amo_dword;
    req.row = view.row;
    req.strb = view.strb;
    req.data = view.data;
    return req;
  endfunction

  logic [QUADS-1:0] push;
  bank_req_t [QUADS-1:0] push_data;
  bank_req_t [QUADS-1:0] queue_head;
  logic [QUADS-1:0] full;
  logic [QUADS-1:0] empty;
  logic [QUADS-1:0][QUEUE_COUNT_W-1:0] count;
  logic [QUADS-1:0] room;
  logic [QUADS-1:0] w_push;
  sreq_t hit_req;
  sreq_t [QUADS-1:0] victim_req;

  // room for a push from the next write stage, counting this cycle's write
  // stage and a waiting fill write
  always_comb begin
    for (int q = 0; q < QUADS; q++) begin
      room[q] = (QUEUE_COUNT_W + 1)'(count[q]) + (QUEUE_COUNT_W + 1)'(w_push[q])
              + (QUEUE_COUNT_W + 1)'(fill_valid && fill_req.quad == QUAD_W'(q))
              < (QUEUE_COUNT_W + 1)'(QUAD_DEPTH);
    end
    evict_room = 1'b1;
    for (int s = 0; s < LINE_SECTORS; s++) begin
      if (c_evict_sector_dirty[s] && !room[SEC_W'(s)^c_set_quad]) begin
        evict_room = 1'b0;
      end
    end
  end

  assign hit_room = room[c_quad];

  // hit and victim reads
  always_comb begin
    hit_req = w_req;
    hit_req.internal = 1'b0;
    hit_req.poison = '0;
    hit_req.quad = w_quad;
    hit_req.row = {w_way, SLICE_W'(SLICE), w_set};
    for (int q = 0; q < QUADS; q++) begin
      victim_req[q] = '0;
      victim_req[q].internal = 1'b1;
      victim_req[q].kind = REQ_READ;
      victim_req[q].dram = 1'b1;
      victim_req[q].slice = SLICE_W'(SLICE);
      victim_req[q].quad = QUAD_W'(q);
      victim_req[q].row = {w_evict_idx, SLICE_W'(SLICE), w_set};
      victim_req[q].tag = TAG_W'({w_wb_idx, SEC_W'(q) ^ w_set[QUAD_W-1:0]});
      victim_req[q].dsec = {w_evict_tag, w_set, SEC_W'(q) ^ w_set[QUAD_W-1:0]};
      w_push[q] = (w_hit && w_quad == QUAD_W'(q))
               || (w_evict && w_evict_sector_dirty[SEC_W'(q)^w_set[QUAD_W-1:0]]);
    end
  end

  assign fill_ready = !full[fill_req.quad] && !w_push[fill_req.quad];

  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    assign push[q] = w_push[q] || (fill_valid && fill_ready && fill_req.quad == QUAD_W'(q));
    assign push_data[q] = to_bank(w_push[q] ? (w_hit ? hit_req : victim_req[q]) : fill_req);

    glg_fifo #(
        .WIDTH($bits(bank_req_t)),
        .DEPTH(QUAD_DEPTH)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push(push[q]),
        .push_data(push_data[q]),
        .full(full[q]),
        .pop(out_ready[q]),
        .pop_data(queue_head[q]),
        .empty(empty[q]),
        .count(count[q])
    );

    assign out_valid[q] = !empty[q];
    assign out_req[q]   = from_bank(queue_head[q]);
  end

  // Accesses queued to each way. A hand-over must not end while a hit, fill or victim read
  // of a walked way waits here, because after the end its row may belong to the scratchpad.
  localparam int WAY_COUNT_W = $clog2(QUADS * QUAD_DEPTH + 1);
  localparam int STEP_W = $clog2(QUADS + 1);

  logic [WAYS-1:0][WAY_COUNT_W-1:0] way_queued;
  logic [WAYS-1:0][STEP_W-1:0] way_pushed;
  logic [WAYS-1:0][STEP_W-1:0] way_popped;
  logic [WAYS-1:0] way_waiting;
  logic [QUADS-1:0][WAY_W-1:0] push_way;
  logic [QUADS-1:0][WAY_W-1:0] head_way;

  always_comb begin
    for (int q = 0; q < QUADS; q++) begin
      push_way[q] = push_data[q].row[ROW_W-1-:WAY_W];
      head_way[q] = queue_head[q].row[ROW_W-1-:WAY_W];
    end
    for (int w = 0; w < WAYS; w++) begin
      way_pushed[w] = '0;
      way_popped[w] = '0;
      for (int q = 0; q < QUADS; q++) begin
        way_pushed[w] += STEP_W'(push[q] && push_way[q] == WAY_W'($unsigned(w)));
        way_popped[w] += STEP_W'(out_ready[q] && head_way[q] == WAY_W'($unsigned(w)));
      end
      way_waiting[w] = way_queued[w] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      way_queued <= '0;
    end else begin
      for (int w = 0; w < WAYS; w++) begin
        way_queued[w] <= way_queued[w] + WAY_COUNT_W'(way_pushed[w]) - WAY_COUNT_W'(way_popped[w]);
      end
    end
  end

  assign walk_queued = ((way_waiting | held_ways) & walk_ways) != '0;

endmodule
