module glg_be_arb_pick
  import glg_pkg::*;
#(
    parameter int RSP_DEPTH = 8,
    parameter int SCRUB_PATIENCE = 255,
    localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1),
    localparam int SCRUB_WAIT_W = $clog2(SCRUB_PATIENCE + 1),
    localparam int COMPARE_W = 17 + 2 * RSP_COUNT_W + SCRUB_WAIT_W + ROW_W
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic owned,
    input logic [WAYS-1:0] handover_ways,

    // queue heads
    input logic lane_valid,
    input logic lane_internal,
    input bank_op_e lane_op,
    input logic [ROW_W-1:0] lane_row,
    input logic [SLICES-1:0] cache_valid,
    input logic [SLICES-1:0] cache_internal,
    input bank_op_e [SLICES-1:0] cache_op,
    input logic [SLICES-1:0][ROW_W-1:0] cache_row,

    // response queues
    input logic [RSP_COUNT_W-1:0] rrsp_count,
    input logic [RSP_COUNT_W-1:0] wrsp_count,
    input logic bank_rd_push,
    input logic bank_wr_push,

    // data array
    input logic rmw_wr_ready,
    input logic scrub_valid,
    input logic [ROW_W-1:0] scrub_row,

    // decisions
    output logic pick_rmw_write,
    output logic pick_scrub,
    output logic pick_lane,
    output logic [SLICES-1:0] pick_cache,
    output logic lane_pop,
    output logic [SLICES-1:0] cache_pop,
    output logic refuse_take,
    output logic refuse_rd_push,
    output logic refuse_wr_push,
    output logic cmd_valid,
    output logic [ROW_W-1:0] rmw_open_row,

    // outputs and state, for the lockstep comparator
    output logic [COMPARE_W-1:0] compare
);

  // response credits
  logic [RSP_COUNT_W-1:0] rd_inflight;
  logic [RSP_COUNT_W-1:0] wr_inflight;
  logic rd_credit;
  logic wr_credit;

  assign rd_credit = (rrsp_count + rd_inflight) < RSP_COUNT_W'(RSP_DEPTH);
  assign wr_credit = (wrsp_count + wr_inflight) < RSP_COUNT_W'(RSP_DEPTH);

  // refused requests wait for a cycle in which the bank returns nothing to their queue
  logic refuse_valid;
  logic refuse_read;
  logic rrsp_push;
  logic wrsp_push;

  assign refuse_rd_push = refuse_valid && refuse_read && !bank_rd_push;
  assign refuse_wr_push = refuse_valid && !refuse_read && !bank_wr_push;
  assign rrsp_push = bank_rd_push || refuse_rd_push;
  assign wrsp_push = bank_wr_push || refuse_wr_push;

  // candidates
  logic rmw_open;
  logic lane_credit;
  logic lane_refused;
  logic lane_ok;
  logic scrub_ok;
  logic [SLICES-1:0] cache_credit;
  logic [SLICES-1:0] cache_blocked;
  logic [SLICES-1:0] cache_ok;

  // a request waits for its response credit and for an open rmw on its row, and while a
  // refusal waits, nothing else is issued that answers into its queue
  assign lane_credit = lane_internal || ((lane_op == BANK_READ) ? rd_credit : wr_credit);
  assign lane_refused = handover_ways[lane_row[ROW_W-1-:WAY_W]];
  assign refuse_take = lane_valid && lane_refused && lane_credit && !refuse_valid;
  assign lane_ok = lane_valid && !lane_refused && lane_credit && !refuse_valid
                && !(rmw_open && (lane_op == BANK_RMW || lane_row == rmw_open_row));
  assign scrub_ok = scrub_valid && !rmw_open;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    assign cache_credit[s] = cache_internal[s]
        || ((cache_op[s] == BANK_READ) ? rd_credit : wr_credit);
    // a refusal taken in this cycle holds the last credit of its queue as well
    assign cache_blocked[s] = !cache_internal[s]
        && ((refuse_valid && ((cache_op[s] == BANK_READ) == refuse_read))
            || (refuse_take && ((cache_op[s] == BANK_READ) == (lane_op == BANK_READ))));
    assign cache_ok[s] = cache_valid[s] && cache_credit[s] && !cache_blocked[s]
        && !(rmw_open && (cache_op[s] == BANK_RMW || cache_row[s] == rmw_open_row));
  end

  // the two slices never share a row, so the slice turn alone orders their heads
  logic slice_turn;
  logic cache_any;
  logic [SLICES-1:0] cache_win;

  assign cache_win[0] = cache_ok[0] && (!cache_ok[1] || !slice_turn);
  assign cache_win[1] = cache_ok[1] && (!cache_ok[0] || slice_turn);
  assign cache_any = |cache_ok;

  // pick for bank cycle now + 2: rmw write, round-robin lane and cache, scrub
  logic free;
  logic rr_cache_first;
  logic [SCRUB_WAIT_W-1:0] scrub_wait;
  logic scrub_urgent;

  assign free = init_done && !owned;
  assign scrub_urgent = scrub_wait == SCRUB_WAIT_W'(SCRUB_PATIENCE);

  always_comb begin
    pick_rmw_write = 1'b0;
    pick_scrub = 1'b0;
    pick_lane = 1'b0;
    pick_cache = '0;
    if (free) begin
      if (rmw_open) begin
        pick_rmw_write = rmw_wr_ready;
      end else if (scrub_ok && scrub_urgent) begin
        pick_scrub = 1'b1;
      end
      if (!pick_rmw_write && !pick_scrub) begin
        if (lane_ok && (!cache_any || !rr_cache_first)) begin
          pick_lane = 1'b1;
        end else if (cache_any) begin
          pick_cache = cache_win;
        end else begin
          pick_scrub = scrub_ok;
        end
      end
    end
  end

  assign lane_pop  = pick_lane || refuse_take;
  assign cache_pop = pick_cache;

  // issued requests that answer into a port queue
  logic pick_any;
  logic open_rmw;
  logic [ROW_W-1:0] open_row;
  logic [SLICES-1:0] cache_rmw;
  logic [SLICES-1:0] cache_rd_issue;
  logic [SLICES-1:0] cache_wr_issue;
  logic rd_issue;
  logic wr_issue;

  for (genvar s = 0; s < SLICES; s++) begin : g_issue
    assign cache_rmw[s] = pick_cache[s] && cache_op[s] == BANK_RMW;
    assign cache_rd_issue[s] = pick_cache[s] && !cache_internal[s] && cache_op[s] == BANK_READ;
    assign cache_wr_issue[s] = pick_cache[s] && !cache_internal[s] && cache_op[s] != BANK_READ;
  end

  assign pick_any = pick_rmw_write || pick_scrub || pick_lane || |pick_cache;
  assign open_rmw = pick_scrub || (pick_lane && lane_op == BANK_RMW) || |cache_rmw;
  assign open_row = pick_scrub ? scrub_row
                  : pick_cache[0] ? cache_row[0] : pick_cache[1] ? cache_row[1] : lane_row;
  assign rd_issue = (pick_lane && !lane_internal && lane_op == BANK_READ) || |cache_rd_issue
                 || (refuse_take && lane_op == BANK_READ);
  assign wr_issue = (pick_lane && !lane_internal && lane_op != BANK_READ) || |cache_wr_issue
                 || (refuse_take && lane_op != BANK_READ);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      rmw_open <= 1'b0;
      rr_cache_first <= 1'b0;
      slice_turn <= 1'b0;
      scrub_wait <= '0;
      rd_inflight <= '0;
      wr_inflight <= '0;
    end else begin
      cmd_valid <= pick_any;
      if (open_rmw) begin
        rmw_open <= 1'b1;
      end else if (pick_rmw_write) begin
        rmw_open <= 1'b0;
      end
      if (pick_lane) begin
        rr_cache_first <= 1'b1;
      end else if (|pick_cache) begin
        rr_cache_first <= 1'b0;
      end
      if (|pick_cache) begin
        slice_turn <= pick_cache[0];
      end
      if (!scrub_valid || pick_scrub) begin
        scrub_wait <= '0;
      end else if (!scrub_urgent) begin
        scrub_wait <= scrub_wait + 1'b1;
      end
      rd_inflight <= rd_inflight + RSP_COUNT_W'(rd_issue) - RSP_COUNT_W'(rrsp_push);
      wr_inflight <= wr_inflight + RSP_COUNT_W'(wr_issue) - RSP_COUNT_W'(wrsp_push);
    end
  end

  always_ff @(posedge clk) begin
    if (open_rmw) begin
      rmw_open_row <= open_row;
    end
  end

  // refusal state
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
      refuse_read <= lane_op == BANK_READ;
    end
  end

  // compared vector, fields without reset only while they are valid
  assign compare = {
    rmw_open ? rmw_open_row : ROW_W'(0),
    scrub_wait,
    wr_inflight,
    rd_inflight,
    slice_turn,
    rr_cache_first,
    refuse_valid && refuse_read,
    refuse_valid,
    rmw_open,
    refuse_wr_push,
    refuse_rd_push,
    refuse_take,
    cache_pop,
    lane_pop,
    pick_cache,
    pick_lane,
    pick_scrub,
    pick_rmw_write,
    cmd_valid
  };

endmodule
