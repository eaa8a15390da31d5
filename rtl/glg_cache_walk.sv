module glg_cache_walk
  import glg_pkg::*;
  import glg_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // active mode, new from two cycles after frame start
    input logic frame_start,
    input logic [SPLIT_W-1:0] cfg_split,
    input logic [WAYS-1:0] cfg_cpu,
    input logic [WAYS-1:0] cfg_acc,
    input logic cfg_ratio_en,

    // ratio controller decision, used instead of the masks when enabled
    input ratio_e ratio,

    // walk steps into the tag pipeline
    output logic step_valid,
    output logic [SLICE_SET_W-1:0] step_set,
    output logic [WAY_W-1:0] step_way,
    input logic step_ready,
    input logic steps_in_pipe,
    input logic writebacks_busy,
    input logic accesses_queued,

    // walk of this slice done, with its write-backs and queued accesses, and the other slice's
    output logic idle,
    input  logic other_idle,

    // allocation candidates of each class
    output logic [WAYS-1:0] cpu_ways,
    output logic [WAYS-1:0] acc_ways,

    // ways of the running walk
    output logic [WAYS-1:0] walk_ways,

    // scratchpad side: ways still held by the cache that the active split gives to the
    // scratchpad, and sectors bound before the latest frame start still in flight
    output logic [WAYS-1:0] handover_ways,
    input logic drain_busy,

    // status
    output logic busy,
    output logic done
);

  function automatic logic [WAYS-1:0] cache_of(logic [SPLIT_W-1:0] split);
    logic [WAYS-1:0] ways;
    for (int w = 0; w < WAYS; w++) begin
      ways[w] = SPLIT_W'(w) >= split;
    end
    return ways;
  endfunction

  // cpu share of the cache ways, rounded down but at least one way, from the lowest way up
  function automatic logic [WAYS-1:0] ratio_cpu(logic [SPLIT_W-1:0] split, ratio_e share);
    logic [SPLIT_W-1:0] count;
    count = (SPLIT_W'(WAYS) - split) >> share;
    if (count == '0 && split != SPLIT_W'(WAYS)) begin
      count = SPLIT_W'(1);
    end
    return ((WAYS'(1) << count) - 1'b1) << split;
  endfunction

  // frame start reaches the active set two cycles later
  logic [1:0] frame_delay;
  logic sample;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_delay <= '0;
    end else begin
      frame_delay <= {frame_delay[0], frame_start};
    end
  end

  assign sample = frame_delay[1];

  // effective mode, the requested one, and the one a hand-over moves to
  logic [SPLIT_W-1:0] eff_split;
  logic [WAYS-1:0] eff_cpu;
  logic [WAYS-1:0] eff_acc;
  logic [SPLIT_W-1:0] req_split;
  logic [WAYS-1:0] req_cpu;
  logic [WAYS-1:0] req_acc;
  logic req_ratio_en;
  logic [WAYS-1:0] want_cpu;
  logic [WAYS-1:0] want_acc;
  logic [SPLIT_W-1:0] nxt_split;
  logic [WAYS-1:0] nxt_cpu;
  logic [WAYS-1:0] nxt_acc;
  logic [WAYS-1:0] eff_cache;
  logic [WAYS-1:0] req_cache;
  logic [WAYS-1:0] cfg_cache;
  logic [WAYS-1:0] leaving;
  logic differ;
  logic start;
  logic finish;

  assign eff_cache = cache_of(eff_split);
  assign req_cache = cache_of(req_split);
  assign cfg_cache = cache_of(cfg_split);
  assign want_cpu = req_ratio_en ? ratio_cpu(req_split, ratio) : req_cpu;
  assign want_acc = req_ratio_en ? req_cache & ~ratio_cpu(req_split, ratio) : req_acc;

  // a cache way is walked when it leaves the cache or either class bit changes, and a
  // ratio decision during a walk waits for it like a mask update
  assign leaving = eff_cache & (~req_cache | ((eff_cpu ^ want_cpu) | (eff_acc ^ want_acc)));
  assign differ = eff_split != req_split || eff_cpu != want_cpu || eff_acc != want_acc;

  // No walk starts between the frame start and the sampling of the new modes. The
  // registers decide on the split from this busy flag at the frame start, and a walk
  // begun in between would hold a split they have already applied.
  assign start = !busy && !frame_start && frame_delay == '0 && differ;

  // step order over the slice's own sets: every walked way of set 0, then of set 1
  logic issuing;
  logic [WAYS-1:0] remaining;
  logic [WAYS-1:0] step_onehot;
  logic [WAYS-1:0] left_after;

  always_comb begin
    step_way = '0;
    step_onehot = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (remaining[w]) begin
        step_way = WAY_W'(w);
        step_onehot = WAYS'(1) << w;
      end
    end
  end

  assign step_valid = issuing;
  assign left_after = remaining & ~step_onehot;
  assign idle = !issuing && !steps_in_pipe && !writebacks_busy && !accesses_queued;
  assign finish = busy && idle && other_idle && !drain_busy;

  // The active set is reset at the same clock edge as this block, so its reset value
  // is only visible from the first cycle after reset. The mode is loaded then, and a
  // single-cycle reset cannot leave the cache in the mode it had before.
  logic loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= 1'b0;
      eff_split <= SPLIT_W'(WAYS);
      eff_cpu <= '0;
      eff_acc <= '0;
      req_split <= SPLIT_W'(WAYS);
      req_cpu <= '0;
      req_acc <= '0;
      req_ratio_en <= 1'b0;
      nxt_split <= SPLIT_W'(WAYS);
      nxt_cpu <= '0;
      nxt_acc <= '0;
      busy <= 1'b0;
      issuing <= 1'b0;
      walk_ways <= '0;
      remaining <= '0;
      step_set <= '0;
      done <= 1'b0;
    end else if (!loaded) begin
      loaded <= 1'b1;
      eff_split <= cfg_split;
      eff_cpu <= cfg_cpu;
      eff_acc <= cfg_acc;
      req_split <= cfg_split;
      req_cpu <= cfg_cpu;
      req_acc <= cfg_acc;
      req_ratio_en <= cfg_ratio_en;
      nxt_split <= cfg_split;
      nxt_cpu <= cfg_cpu;
      nxt_acc <= cfg_acc;
    end else begin
      done <= 1'b0;

      // the registers keep the split during a hand-over, so it is taken as it stands
      if (sample) begin
        req_split <= cfg_split;
        req_cpu <= cfg_cpu;
        req_acc <= cfg_acc;
        req_ratio_en <= cfg_ratio_en;
      end

      if (start) begin
        busy <= 1'b1;
        nxt_split <= req_split;
        nxt_cpu <= want_cpu;
        nxt_acc <= want_acc;
        walk_ways <= leaving;
        remaining <= leaving;
        issuing <= leaving != '0;
        step_set <= '0;
      end else if (issuing && step_ready) begin
        if (left_after != '0) begin
          remaining <= left_after;
        end else begin
          remaining <= walk_ways;
          step_set  <= step_set + 1'b1;
          if (step_set == SLICE_SET_W'(SLICE_SETS - 1)) begin
            issuing <= 1'b0;
          end
        end
      end

      if (finish) begin
        busy <= 1'b0;
        walk_ways <= '0;
        eff_split <= nxt_split;
        eff_cpu <= nxt_cpu;
        eff_acc <= nxt_acc;
        done <= 1'b1;
      end
    end
  end

  // allocation keeps the old mode, less the walked ways, until the hand-over ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpu_ways <= '0;
      acc_ways <= '0;
    end else begin
      cpu_ways <= eff_cpu & eff_cache & ~walk_ways;
      acc_ways <= eff_acc & eff_cache & ~walk_ways;
    end
  end

  // ways the active split gives away, refused until their walk ends
  assign handover_ways = eff_cache & ~cfg_cache;

endmodule
