module glg_be_arb_quad
  import glg_pkg::*;
#(
    parameter int LANE_DEPTH = 4,
    parameter int RSP_DEPTH = 8,
    parameter int SCRUB_PATIENCE = 255,
    localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1),
    localparam int SCRUB_WAIT_W = $clog2(SCRUB_PATIENCE + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic owned,

    // rows of ways in hand-over are refused
    input logic [WAYS-1:0] handover_ways,

    // requests
    input  logic  lane_valid,
    input  sreq_t lane_req,
    output logic  lane_ready,
    input  logic  cache_valid,
    input  sreq_t cache_req,
    output logic  cache_ready,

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
    output logic int_rd_valid,
    output bank_rd_t int_rd,
    output logic int_ack_valid,
    output bank_ack_t int_ack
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
  logic cache_skid_ready;
  logic cache_head_valid;
  logic cache_pop;
  bank_cmd_t cache_in;
  bank_cmd_t cache_cmd;

  assign cache_in = to_cmd(cache_req);

  glg_port_skid #(
      .WIDTH($bits(bank_cmd_t))
  ) u_cache_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cache_valid),
      .in_ready(cache_skid_ready),
      .in_data(cache_in),
      .out_valid(cache_head_valid),
      .out_ready(cache_pop),
      .out_data(cache_cmd)
  );

  assign cache_ready = cache_valid && cache_skid_ready;

  // response queues and their credits
  logic rrsp_push;
  logic wrsp_push;
  logic rrsp_full;
  logic wrsp_full;
  logic rrsp_empty;
  logic wrsp_empty;
  logic [RSP_COUNT_W-1:0] rrsp_count;
  logic [RSP_COUNT_W-1:0] wrsp_count;
  logic [RSP_COUNT_W-1:0] rd_inflight;
  logic [RSP_COUNT_W-1:0] wr_inflight;
  logic rd_credit;
  logic wr_credit;
  rrsp_t rrsp_in;
  wrsp_t wrsp_in;

  // refused requests wait for a cycle in which the bank returns nothing to their queue
  logic refuse_valid;
  logic refuse_read;
  logic [PORT_W-1:0] refuse_port;
  logic [TAG_W-1:0] refuse_tag;
  logic refuse_rd_push;
  logic refuse_wr_push;
  logic bank_rd_push;
  logic bank_wr_push;

  assign bank_rd_push = rd_valid && !rd.src.internal;
  assign bank_wr_push = ack_valid && !ack.src.internal;
  assign refuse_rd_push = refuse_valid && refuse_read && !bank_rd_push;
  assign refuse_wr_push = refuse_valid && !refuse_read && !bank_wr_push;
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

  assign int_rd_valid = rd_valid && rd.src.internal;
  assign int_rd = rd;
  assign int_ack_valid = ack_valid && ack.src.internal;
  assign int_ack = ack;

  assign rd_credit = (rrsp_count + rd_inflight) < RSP_COUNT_W'(RSP_DEPTH);
  assign wr_credit = (wrsp_count + wr_inflight) < RSP_COUNT_W'(RSP_DEPTH);

  // candidate commands
  logic rmw_open;
  logic [ROW_W-1:0] rmw_open_row;
  bank_cmd_t scrub_cmd;
  bank_cmd_t rmw_write_cmd;
  logic lane_ok;
  logic cache_ok;
  logic scrub_ok;

  // a request waits for its response credit and for an open rmw on its row, and while a
  // refusal waits, nothing else is issued that answers into its queue
  logic lane_credit;
  logic cache_credit;
  logic lane_refused;
  logic refuse_take;
  logic cache_blocked;

  assign lane_credit = lane_cmd.src.internal
                    || ((lane_cmd.op == BANK_READ) ? rd_credit : wr_credit);
  assign cache_credit = cache_cmd.src.internal
                     || ((cache_cmd.op == BANK_READ) ? rd_credit : wr_credit);
  assign lane_refused = handover_ways[lane_cmd.row[ROW_W-1-:WAY_W]];
  assign refuse_take = !lane_empty && lane_refused && lane_credit && !refuse_valid;
  // a refusal taken in this cycle holds the last credit of its queue as well
  assign cache_blocked = !cache_cmd.src.internal
      && ((refuse_valid && ((cache_cmd.op == BANK_READ) == refuse_read))
          || (refuse_take && ((cache_cmd.op == BANK_READ) == (lane_cmd.op == BANK_READ))));
  assign lane_ok = !lane_empty && !lane_refused && lane_credit && !refuse_valid
                && !(rmw_open && (lane_cmd.op == BANK_RMW || lane_cmd.row == rmw_open_row));
  assign cache_ok = cache_head_valid && cache_credit && !cache_blocked
                 && !(rmw_open && (cache_cmd.op == BANK_RMW || cache_cmd.row == rmw_open_row));
  assign scrub_ok = scrub_valid && !rmw_open;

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

  // pick for bank cycle now + 2: rmw write, round-robin lane and cache, scrub
  logic free;
  logic rr_cache_first;
  logic [SCRUB_WAIT_W-1:0] scrub_wait;
  logic scrub_urgent;
  logic pick_rmw_write;
  logic pick_scrub;
  logic pick_lane;
  logic pick_cache;
  logic pick_any;
  bank_cmd_t pick_cmd;

  assign free = init_done && !owned;
  assign scrub_urgent = scrub_wait == SCRUB_WAIT_W'(SCRUB_PATIENCE);

  always_comb begin
    pick_rmw_write = 1'b0;
    pick_scrub = 1'b0;
    pick_lane = 1'b0;
    pick_cache = 1'b0;
    if (free) begin
      if (rmw_open) begin
        pick_rmw_write = rmw_wr_ready;
      end else if (scrub_ok && scrub_urgent) begin
        pick_scrub = 1'b1;
      end
      if (!pick_rmw_write && !pick_scrub) begin
        if (lane_ok && (!cache_ok || !rr_cache_first)) begin
          pick_lane = 1'b1;
        end else if (cache_ok) begin
          pick_cache = 1'b1;
        end else begin
          pick_scrub = scrub_ok;
        end
      end
    end
  end

  assign pick_any  = pick_rmw_write || pick_scrub || pick_lane || pick_cache;
  assign lane_pop  = pick_lane || refuse_take;
  assign cache_pop = pick_cache;

  always_comb begin
    if (pick_rmw_write) begin
      pick_cmd = rmw_write_cmd;
    end else if (pick_scrub) begin
      pick_cmd = scrub_cmd;
    end else if (pick_cache) begin
      pick_cmd = cache_cmd;
    end else begin
      pick_cmd = lane_cmd;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      rmw_open <= 1'b0;
      rr_cache_first <= 1'b0;
      scrub_wait <= '0;
      rd_inflight <= '0;
      wr_inflight <= '0;
    end else begin
      cmd_valid <= pick_any;
      if (pick_any && pick_cmd.op == BANK_RMW) begin
        rmw_open <= 1'b1;
      end else if (pick_rmw_write) begin
        rmw_open <= 1'b0;
      end
      if (pick_lane) begin
        rr_cache_first <= 1'b1;
      end else if (pick_cache) begin
        rr_cache_first <= 1'b0;
      end
      if (!scrub_valid || pick_scrub) begin
        scrub_wait <= '0;
      end else if (!scrub_urgent) begin
        scrub_wait <= scrub_wait + 1'b1;
      end
      rd_inflight <= rd_inflight
                   + RSP_COUNT_W'((pick_lane || pick_cache) && !pick_cmd.src.internal
                                  && pick_cmd.op == BANK_READ)
                   + RSP_COUNT_W'(refuse_take && lane_cmd.op == BANK_READ)
                   - RSP_COUNT_W'(rrsp_push);
      wr_inflight <= wr_inflight
                   + RSP_COUNT_W'((pick_lane || pick_cache) && !pick_cmd.src.internal
                                  && pick_cmd.op != BANK_READ)
                   + RSP_COUNT_W'(refuse_take && lane_cmd.op != BANK_READ)
                   - RSP_COUNT_W'(wrsp_push);
    end
  end

  always_ff @(posedge clk) begin
    if (pick_any) begin
      cmd <= pick_cmd;
    end
    if (pick_any && pick_cmd.op == BANK_RMW) begin
      rmw_open_row <= pick_cmd.row;
    end
  end

  // refusal register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refuse_valid <= 1'b0;
    end else if (refuse_take) begin
      refuse_valid <= 1'b1;
    end else if (refuse_rd_push || refuse_wr_push) begin
      refuse_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (refuse_take) begin
      refuse_read <= lane_cmd.op == BANK_READ;
      refuse_port <= lane_cmd.src.port;
      refuse_tag  <= lane_cmd.src.tag;
    end
  end

endmodule
