module glg_be_arb_quad
  import glg_pkg::*;
#(
    parameter int LANE_DEPTH = 4,
    parameter int RSP_DEPTH = 8,
    parameter int SCRUB_PATIENCE = 255,
    parameter int Q = 0,
    localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1),
    localparam int SCRUB_WAIT_W = $clog2(SCRUB_PATIENCE + 1),
    localparam int COMPARE_W = 17 + 2 * RSP_COUNT_W + SCRUB_WAIT_W + ROW_W
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic owned,

    // rows of ways in hand-over are refused
    input logic [WAYS-1:0] handover_ways,

    // requests
    input logic lane_valid,
    input sreq_t lane_req,
    output logic lane_ready,
    input logic [SLICES-1:0] cache_valid,
    input sreq_t [SLICES-1:0] cache_req,
    output logic [SLICES-1:0] cache_ready,

    // ways of the cache accesses waiting in the skids for a bank cycle
    output logic [SLICES-1:0][WAYS-1:0] held_ways,

    // data array
    output logic cmd_valid,
    output bank_cmd_t cmd,
    input logic rmw_wr_ready,
    input logic scrub_valid,
    input logic [ROW_W-1:0] scrub_row,
    input logic rd_valid,
    input bank_rd_t rd,
    input logic ack_valid,
    input bank_ack_t ack,

    // responses
    output logic rrsp_valid,
    output rrsp_t rrsp,
    input logic rrsp_ready,
    output logic wrsp_valid,
    output wrsp_t wrsp,
    input logic wrsp_ready,
    output logic [SLICES-1:0] int_rd_valid,
    output bank_rd_t int_rd,
    output logic [SLICES-1:0] int_ack_valid,
    output bank_ack_t int_ack,

    // lockstep self-test and result
    input logic inject,
    input logic [SAFE_INDEX_W-1:0] inject_index,
    output logic mismatch
);

  // request to bank command
  /* verilator lint_off UNUSEDSIGNAL */
  // the mapping fields were used upstream, and the quadrant needs only the row
  function automatic bank_cmd_t to_cmd(sreq_t req);
    /* verilator lint_on UNUSEDSIGNAL */
    bank_cmd_t result;
    logic whole;
    whole = 1'b1;
    for (int g = 0; g < GRANULES; g++) begin
      if (req.strb[g*GRANULE_BYTES+:GRANULE_BYTES] != '0
          && req.strb[g*GRANULE_BYTES+:GRANULE_BYTES] != '1) begin
        whole = 1'b0;
      end
    end
    result.src.internal = req.internal;
    result.src.port = req.port;
    result.src.tag = req.tag;
    result.row = req.row;
    result.amo = AMO_NONE;
    if (req.kind != REQ_READ && req.kind != REQ_WRITE) begin
      // an atomic without an opcode reaches the bank as malformed
      result.amo = (req.amo == AMO_NONE) ? amo_op_e'('1) : req.amo;
    end
    result.amo_dword = req.amo_dword;
    result.poison = req.poison;
    result.strb = req.strb;
    result.data = req.data;
    if (req.kind == REQ_READ) begin
      result.op = BANK_READ;
    end else if (req.kind == REQ_WRITE && whole) begin
      result.op = BANK_WRITE;
    end else begin
      result.op = BANK_RMW;
    end
    return result;
  endfunction

  // lane queue, holding bank commands
  logic lane_full;
  logic lane_empty;
  logic [$clog2(LANE_DEPTH+1)-1:0] unused_lane_count;
  logic lane_pop;
  bank_cmd_t lane_in;
  bank_cmd_t lane_cmd;

  assign lane_in = to_cmd(lane_req);

  glg_fifo #(
      .WIDTH($bits(bank_cmd_t)),
      .DEPTH(LANE_DEPTH)
  ) u_lane_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(lane_valid),
      .push_data(lane_in),
      .full(lane_full),
      .pop(lane_pop),
      .pop_data(lane_cmd),
      .empty(lane_empty),
      .count(unused_lane_count)
  );

  assign lane_ready = !lane_full;

  // cache requests enter a skid so that cache_ready comes from a flop and not
  // from the decode and hazard checks on the request. Ready is still gated by
  // valid because the cache advances its pipeline on it.
  logic [SLICES-1:0] cache_skid_ready;
  logic [SLICES-1:0] cache_head_valid;
  logic [SLICES-1:0] cache_pop;
  logic [SLICES-1:0] cache_held_valid;
  bank_cmd_t [SLICES-1:0] cache_in;
  bank_cmd_t [SLICES-1:0] cache_cmd;
  bank_cmd_t [SLICES-1:0] cache_held;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    // an internal access carries its slice in the port field, which comes back with
    // the bank result and steers it to that slice
    always_comb begin
      cache_in[s] = to_cmd(cache_req[s]);
      if (cache_req[s].internal) begin
        cache_in[s].src.port = PORT_W'(s);
      end
    end

    glg_port_skid #(
        .WIDTH($bits(bank_cmd_t))
    ) u_cache_skid (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(cache_valid[s]),
        .in_ready(cache_skid_ready[s]),
        .in_data(cache_in[s]),
        .out_valid(cache_head_valid[s]),
        .out_ready(cache_pop[s]),
        .out_data(cache_cmd[s]),
        .held_valid(cache_held_valid[s]),
        .held_data(cache_held[s])
    );

    // The ways are decoded from the skid flops. An access shows here from the cycle in
    // which the slice's queue stops counting it until the cycle after its pick, so a
    // hand-over cannot end between the two.
    always_comb begin
      held_ways[s] = '0;
      if (cache_head_valid[s]) begin
        held_ways[s][cache_cmd[s].row[ROW_W-1-:WAY_W]] = 1'b1;
      end
      if (cache_held_valid[s]) begin
        held_ways[s][cache_held[s].row[ROW_W-1-:WAY_W]] = 1'b1;
      end
    end

    assign cache_ready[s] = cache_valid[s] && cache_skid_ready[s];
    assign int_rd_valid[s] = rd_valid && rd.src.internal && rd.src.port[SLICE_W-1:0] == SLICE_W'(s);
    assign int_ack_valid[s] = ack_valid && ack.src.internal
                           && ack.src.port[SLICE_W-1:0] == SLICE_W'(s);
  end

  // response queues
  logic rrsp_push;
  logic wrsp_push;
  logic rrsp_full;
  logic wrsp_full;
  logic rrsp_empty;
  logic wrsp_empty;
  logic [RSP_COUNT_W-1:0] rrsp_count;
  logic [RSP_COUNT_W-1:0] wrsp_count;
  logic bank_rd_push;
  logic bank_wr_push;
  logic refuse_rd_push;
  logic refuse_wr_push;
  rrsp_t rrsp_in;
  wrsp_t wrsp_in;

  // the refused request's port and tag
  logic refuse_take;
  logic [PORT_W-1:0] refuse_port;
  logic [TAG_W-1:0] refuse_tag;

  assign bank_rd_push = rd_valid && !rd.src.internal;
  assign bank_wr_push = ack_valid && !ack.src.internal;
  assign rrsp_push = bank_rd_push || refuse_rd_push;
  assign wrsp_push = bank_wr_push || refuse_wr_push;

  always_comb begin
    rrsp_in.port = rd.src.port;
    rrsp_in.tag = rd.src.tag;
    rrsp_in.err = 1'b0;
    rrsp_in.poison = rd.poison;
    rrsp_in.data = rd.data;
    wrsp_in.port = ack.src.port;
    wrsp_in.tag = ack.src.tag;
    wrsp_in.err = ack.err;
    wrsp_in.old = ack.old;
    if (refuse_rd_push) begin
      rrsp_in = '0;
      rrsp_in.port = refuse_port;
      rrsp_in.tag = refuse_tag;
      rrsp_in.err = 1'b1;
    end
    if (refuse_wr_push) begin
      wrsp_in = '0;
      wrsp_in.port = refuse_port;
      wrsp_in.tag = refuse_tag;
      wrsp_in.err = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (refuse_take) begin
      refuse_port <= lane_cmd.src.port;
      refuse_tag  <= lane_cmd.src.tag;
    end
  end

  // read responses are queued in a RAM
  glg_fifo_ram #(
      .WIDTH($bits(rrsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rrsp_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(rrsp_push),
      .push_data(rrsp_in),
      .full(rrsp_full),
      .pop(rrsp_ready),
      .pop_data(rrsp),
      .empty(rrsp_empty),
      .count(rrsp_count)
  );

  glg_fifo #(
      .WIDTH($bits(wrsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_wrsp_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(wrsp_push),
      .push_data(wrsp_in),
      .full(wrsp_full),
      .pop(wrsp_ready),
      .pop_data(wrsp),
      .empty(wrsp_empty),
      .count(wrsp_count)
  );

  assign rrsp_valid = !rrsp_empty;
  assign wrsp_valid = !wrsp_empty;

  assign int_rd = rd;
  assign int_ack = ack;

  // decision inputs, also delayed for the copy
  typedef struct packed {
    logic init_done;
    logic owned;
    logic [WAYS-1:0] handover_ways;
    logic lane_valid;
    logic lane_internal;
    bank_op_e lane_op;
    logic [ROW_W-1:0] lane_row;
    logic [SLICES-1:0] cache_valid;
    logic [SLICES-1:0] cache_internal;
    bank_op_e [SLICES-1:0] cache_op;
    logic [SLICES-1:0][ROW_W-1:0] cache_row;
    logic [RSP_COUNT_W-1:0] rrsp_count;
    logic [RSP_COUNT_W-1:0] wrsp_count;
    logic bank_rd_push;
    logic bank_wr_push;
    logic rmw_wr_ready;
    logic scrub_valid;
    logic [ROW_W-1:0] scrub_row;
  } pick_in_t;

  pick_in_t pick_in;

  assign pick_in.init_done = init_done;
  assign pick_in.owned = owned;
  assign pick_in.handover_ways = handover_ways;
  assign pick_in.lane_valid = !lane_empty;
  assign pick_in.lane_internal = lane_cmd.src.internal;
  assign pick_in.lane_op = lane_cmd.op;
  assign pick_in.lane_row = lane_cmd.row;
  assign pick_in.cache_valid = cache_head_valid;

  for (genvar s = 0; s < SLICES; s++) begin : g_head
    assign pick_in.cache_internal[s] = cache_cmd[s].src.internal;
    assign pick_in.cache_op[s] = cache_cmd[s].op;
    assign pick_in.cache_row[s] = cache_cmd[s].row;
  end

  assign pick_in.rrsp_count = rrsp_count;
  assign pick_in.wrsp_count = wrsp_count;
  assign pick_in.bank_rd_push = bank_rd_push;
  assign pick_in.bank_wr_push = bank_wr_push;
  assign pick_in.rmw_wr_ready = rmw_wr_ready;
  assign pick_in.scrub_valid = scrub_valid;
  assign pick_in.scrub_row = scrub_row;

  // main copy, kept as its own instance through synthesis so that it cannot merge with the copy
  logic pick_rmw_write;
  logic pick_scrub;
  logic pick_lane;
  logic [SLICES-1:0] pick_cache;
  logic [ROW_W-1:0] rmw_open_row;
  logic [COMPARE_W-1:0] main_compare;

  (* keep_hierarchy *)
  glg_be_arb_pick #(
      .RSP_DEPTH(RSP_DEPTH),
      .SCRUB_PATIENCE(SCRUB_PATIENCE)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(pick_in.init_done),
      .owned(pick_in.owned),
      .handover_ways(pick_in.handover_ways),
      .lane_valid(pick_in.lane_valid),
      .lane_internal(pick_in.lane_internal),
      .lane_op(pick_in.lane_op),
      .lane_row(pick_in.lane_row),
      .cache_valid(pick_in.cache_valid),
      .cache_internal(pick_in.cache_internal),
      .cache_op(pick_in.cache_op),
      .cache_row(pick_in.cache_row),
      .rrsp_count(pick_in.rrsp_count),
      .wrsp_count(pick_in.wrsp_count),
      .bank_rd_push(pick_in.bank_rd_push),
      .bank_wr_push(pick_in.bank_wr_push),
      .rmw_wr_ready(pick_in.rmw_wr_ready),
      .scrub_valid(pick_in.scrub_valid),
      .scrub_row(pick_in.scrub_row),
      .pick_rmw_write(pick_rmw_write),
      .pick_scrub(pick_scrub),
      .pick_lane(pick_lane),
      .pick_cache(pick_cache),
      .lane_pop(lane_pop),
      .cache_pop(cache_pop),
      .refuse_take(refuse_take),
      .refuse_rd_push(refuse_rd_push),
      .refuse_wr_push(refuse_wr_push),
      .cmd_valid(cmd_valid),
      .rmw_open_row(rmw_open_row),
      .compare(main_compare)
  );

  // bank command of the main copy's pick
  bank_cmd_t scrub_cmd;
  bank_cmd_t rmw_write_cmd;
  bank_cmd_t pick_cmd;

  always_comb begin
    scrub_cmd = '0;
    scrub_cmd.op = BANK_RMW;
    scrub_cmd.src.internal = 1'b1;
    scrub_cmd.src.port = '1;
    scrub_cmd.row = scrub_row;
    scrub_cmd.amo = AMO_NONE;
    rmw_write_cmd = '0;
    rmw_write_cmd.op = BANK_RMW_WRITE;
    rmw_write_cmd.row = rmw_open_row;
  end

  always_comb begin
    if (pick_rmw_write) begin
      pick_cmd = rmw_write_cmd;
    end else if (pick_scrub) begin
      pick_cmd = scrub_cmd;
    end else if (pick_cache[0]) begin
      pick_cmd = cache_cmd[0];
    end else if (pick_cache[1]) begin
      pick_cmd = cache_cmd[1];
    end else begin
      pick_cmd = lane_cmd;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_rmw_write || pick_scrub || pick_lane || |pick_cache) begin
      cmd <= pick_cmd;
    end
  end

  // delayed copy, which drives nothing but the comparator
  pick_in_t copy_in;
  logic copy_rst_n;
  logic [COMPARE_W-1:0] main_delayed;
  logic [COMPARE_W-1:0] copy_compare;

  glg_lockstep_pipe #(
      .WIDTH($bits(pick_in_t)),
      .DEPTH(LOCKSTEP_DELAY)
  ) u_in_pipe (
      .clk(clk),
      .in_value(pick_in),
      .out_value(copy_in)
  );

  glg_lockstep_pipe #(
      .WIDTH(1),
      .DEPTH(LOCKSTEP_DELAY)
  ) u_rst_pipe (
      .clk(clk),
      .in_value(rst_n),
      .out_value(copy_rst_n)
  );

  glg_lockstep_pipe #(
      .WIDTH(COMPARE_W),
      .DEPTH(LOCKSTEP_DELAY)
  ) u_out_pipe (
      .clk(clk),
      .in_value(main_compare),
      .out_value(main_delayed)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  (* keep_hierarchy *)
  glg_be_arb_pick #(
      .RSP_DEPTH(RSP_DEPTH),
      .SCRUB_PATIENCE(SCRUB_PATIENCE)
  ) u_pick_copy (
      .clk(clk),
      .rst_n(copy_rst_n),
      .init_done(copy_in.init_done),
      .owned(copy_in.owned),
      .handover_ways(copy_in.handover_ways),
      .lane_valid(copy_in.lane_valid),
      .lane_internal(copy_in.lane_internal),
      .lane_op(copy_in.lane_op),
      .lane_row(copy_in.lane_row),
      .cache_valid(copy_in.cache_valid),
      .cache_internal(copy_in.cache_internal),
      .cache_op(copy_in.cache_op),
      .cache_row(copy_in.cache_row),
      .rrsp_count(copy_in.rrsp_count),
      .wrsp_count(copy_in.wrsp_count),
      .bank_rd_push(copy_in.bank_rd_push),
      .bank_wr_push(copy_in.bank_wr_push),
      .rmw_wr_ready(copy_in.rmw_wr_ready),
      .scrub_valid(copy_in.scrub_valid),
      .scrub_row(copy_in.scrub_row),
      .pick_rmw_write(),
      .pick_scrub(),
      .pick_lane(),
      .pick_cache(),
      .lane_pop(),
      .cache_pop(),
      .refuse_take(),
      .refuse_rd_push(),
      .refuse_wr_push(),
      .cmd_valid(),
      .rmw_open_row(),
      .compare(copy_compare)
  );

  glg_lockstep_cmp #(
      .WIDTH(COMPARE_W),
      .BASE (Q * COMPARE_W)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .main_value(main_delayed),
      .copy_value(copy_compare),
      .inject(inject),
      .inject_index(inject_index),
      .enable(),
      .mismatch(mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
