module glg_partition
  import glg_pkg::*;
#(
    parameter int PART = 0
) (
    input logic clk,
    input logic rst_n,
    glg_cfg_if.unit cfg,
    input logic chirp_start,
    input logic frame_start,

    // best-effort lanes and responses
    glg_sreq_if.dst sp_lane  [ QUADS],
    glg_sreq_if.dst dram_lane[SLICES],
    glg_rrsp_if.src sp_rrsp  [ QUADS],
    glg_wrsp_if.src sp_wrsp  [ QUADS],
    glg_rrsp_if.src dram_rrsp[SLICES],
    glg_wrsp_if.src dram_wrsp[SLICES],

    // reserved lanes and returns
    glg_rsv_lane_if.dst rsv_lane[QUADS],
    glg_rsv_rsp_if.src  rsv_rsp [QUADS],

    // grant broadcast
    output grant_t grant,
    output logic [NUM_PORTS-1:0] owns_any,
    output logic full_table,

    // sectors in flight per frame parity over all ports, and ways refused to the scratchpad
    input logic [1:0] inflight,
    output logic [WAYS-1:0] handover_ways,

    // dram channels, one per slice, and the ports that each channel's read queue holds
    glg_dram_if.ctrl phy[SLICES],
    output logic [SLICES-1:0][NUM_PORTS-1:0] rd_hold,

    // status: events of the bank, and dram read errors of each slice's channel
    output event_t evt,
    output event_t [SLICES-1:0] chan_evt,
    output logic handover_busy,
    output logic handover_done,
    output logic init_done,

    // lockstep, table parity and ownership errors, and the self-test
    input safe_test_t test,
    output logic [SAFE_PART_GROUPS-1:0] safety
);

  grant_t local_grant;
  logic owner_error;
  logic bank_init_done;
  logic [SLICES-1:0] cache_init_done;
  logic [SLICES-1:0][QUADS-1:0] int_rd_valid;
  bank_rd_t [QUADS-1:0] int_rd;
  logic [SLICES-1:0][QUADS-1:0] int_ack_valid;
  bank_ack_t [QUADS-1:0] int_ack;

  glg_bank_if bank_bus ();
  glg_dreq_if dreq[SLICES] ();
  glg_sreq_if cache_req[SLICES*QUADS] ();
  logic [SLICES-1:0][WAYS-1:0] held_ways;
  logic drain_busy;

  // lockstep and check errors, each from a register of its unit
  logic sched_error;
  logic parity_error;
  logic arb_error;

  glg_slot_sched #(
      .PART(PART)
  ) u_slot_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .chirp_start(chirp_start),
      .frame_start(frame_start),
      .test(test),
      .grant(grant),
      .owns_any(owns_any),
      .local_grant(local_grant),
      .full_table(full_table),
      .sched_error(sched_error),
      .parity_error(parity_error)
  );

  glg_be_arb #(
      .PART(PART)
  ) u_be_arb (
      .clk(clk),
      .rst_n(rst_n),
      .lane(sp_lane),
      .cache_req(cache_req),
      .held_ways(held_ways),
      .rsv(rsv_lane),
      .rsv_rsp(rsv_rsp),
      .local_grant(local_grant),
      .bank(bank_bus),
      .handover_ways(handover_ways),
      .rrsp(sp_rrsp),
      .wrsp(sp_wrsp),
      .int_rd_valid(int_rd_valid),
      .int_rd(int_rd),
      .int_ack_valid(int_ack_valid),
      .int_ack(int_ack),
      .test(test),
      .arb_error(arb_error)
  );

  // A hand-over ends only after every sector bound before the latest frame start is done.
  // The counts of handshakes just before a frame start arrive two cycles after the parity
  // flips, so those two cycles are held too.
  logic [1:0] frame_recent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_recent <= '0;
    end else begin
      frame_recent <= {frame_recent[0], frame_start};
    end
  end

  assign drain_busy = inflight[!cfg.frame_parity] || frame_recent != '0;

  glg_bank #(
      .PART(PART)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .bus(bank_bus),
      .evt(evt),
      .local_grant(local_grant),
      .test(test),
      .owner_error(owner_error)
  );

  // ratio controller over the accelerator lookups of both slices
  glg_cache_pkg::ratio_e ratio;
  logic [SLICES-1:0] ratio_lookup;
  logic [SLICES-1:0] ratio_miss;
  /* verilator lint_off UNUSEDSIGNAL */
  // the decision pulse is watched inside the controller, by its checker
  logic ratio_decided;
  /* verilator lint_on UNUSEDSIGNAL */

  glg_cache_ratio u_ratio (
      .clk(clk),
      .rst_n(rst_n),
      .enable(cfg.part[PART].ratio_en),
      .thr_low(cfg.part[PART].thr_low),
      .thr_high(cfg.part[PART].thr_high),
      .interval(cfg.part[PART].interval),
      .lookup(ratio_lookup),
      .miss(ratio_miss),
      .ratio(ratio),
      .decided(ratio_decided)
  );

  // cache slices, each over a channel of its own
  logic [SLICES-1:0][WAYS-1:0] slice_handover_ways;
  logic [SLICES-1:0] slice_handover_busy;
  logic [SLICES-1:0] slice_handover_done;
  logic [SLICES-1:0] walk_idle;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    glg_sreq_if slice_req[QUADS] ();

    // cache heads of the slice, in the arbiter's order of slice then quadrant
    for (genvar q = 0; q < QUADS; q++) begin : g_quad
      assign cache_req[s*QUADS+q].valid = slice_req[q].valid;
      assign cache_req[s*QUADS+q].req = slice_req[q].req;
      assign slice_req[q].ready = cache_req[s*QUADS+q].ready;
    end

    glg_cache #(
        .PART (PART),
        .SLICE(s)
    ) u_cache (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg),
        .frame_start(frame_start),
        .lane(dram_lane[s]),
        .bank_req(slice_req),
        .int_rd_valid(int_rd_valid[s]),
        .int_rd(int_rd),
        .int_ack_valid(int_ack_valid[s]),
        .int_ack(int_ack),
        .held_ways(held_ways[s]),
        .rrsp(dram_rrsp[s]),
        .wrsp(dram_wrsp[s]),
        .dram(dreq[s]),
        .handover_ways(slice_handover_ways[s]),
        .drain_busy(drain_busy),
        .handover_busy(slice_handover_busy[s]),
        .handover_done(slice_handover_done[s]),
        .walk_idle(walk_idle[s]),
        .other_walk_idle(walk_idle[SLICES-1-s]),
        .ratio(ratio),
        .ratio_lookup(ratio_lookup[s]),
        .ratio_miss(ratio_miss[s]),
        .evt(chan_evt[s]),
        .init_done(cache_init_done[s])
    );

    glg_dram_sched #(
        .CHAN(PART * SLICES + s)
    ) u_dram_sched (
        .clk    (clk),
        .rst_n  (rst_n),
        .cfg    (cfg),
        .req    (dreq[s]),
        .phy    (phy[s]),
        .rd_hold(rd_hold[s])
    );
  end

  // The slices keep the same mode state and start and end every walk in the same cycle,
  // so either one speaks for the partition.
  assign handover_ways = slice_handover_ways[0];
  assign handover_busy = slice_handover_busy[0];
  assign handover_done = slice_handover_done[0];

  assign init_done = bank_init_done && cache_init_done == '1;

  assign safety = {owner_error, parity_error, arb_error, sched_error};
  assign bank_init_done = bank_bus.init_done;

endmodule
