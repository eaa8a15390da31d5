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
    glg_sreq_if.dst sp_lane  [QUADS],
    glg_sreq_if.dst dram_lane,
    glg_rrsp_if.src sp_rrsp  [QUADS],
    glg_wrsp_if.src sp_wrsp  [QUADS],
    glg_rrsp_if.src dram_rrsp,
    glg_wrsp_if.src dram_wrsp,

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

    // dram channel
    glg_dram_if.ctrl phy,

    // status
    output event_t evt,
    output logic   handover_busy,
    output logic   handover_done,
    output logic   init_done,

    // lockstep, table parity and ownership errors, and the self-test
    input safe_test_t test,
    output logic [SAFE_PART_GROUPS-1:0] safety
);

  grant_t local_grant;
  logic owner_error;
  event_t bank_evt;
  event_t cache_evt;
  logic bank_init_done;
  logic cache_init_done;
  logic [QUADS-1:0] int_rd_valid;
  bank_rd_t [QUADS-1:0] int_rd;
  logic [QUADS-1:0] int_ack_valid;
  bank_ack_t [QUADS-1:0] int_ack;

  glg_bank_if bank_bus ();
  glg_dreq_if dreq ();
  glg_sreq_if cache_req[QUADS] ();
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
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .bus  (bank_bus),
      .evt  (bank_evt),
      .local_grant(local_grant),
      .test(test),
      .owner_error(owner_error)
  );

  glg_cache #(
      .PART(PART)
  ) u_cache (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .frame_start(frame_start),
      .lane(dram_lane),
      .bank_req(cache_req),
      .int_rd_valid(int_rd_valid),
      .int_rd(int_rd),
      .int_ack_valid(int_ack_valid),
      .int_ack(int_ack),
      .rrsp(dram_rrsp),
      .wrsp(dram_wrsp),
      .dram(dreq),
      .handover_ways(handover_ways),
      .drain_busy(drain_busy),
      .handover_busy(handover_busy),
      .handover_done(handover_done),
      .evt(cache_evt),
      .init_done(cache_init_done)
  );

  glg_dram_sched #(
      .PART(PART)
  ) u_dram_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .req  (dreq),
      .phy  (phy)
  );

  // event merge, bank address first
  always_comb begin
    evt = bank_evt | cache_evt;
    evt.addr = (bank_evt.ecc_single != '0 || bank_evt.ecc_double != '0) ? bank_evt.addr
                                                                          : cache_evt.addr;
  end

  assign init_done = bank_init_done && cache_init_done;

  assign safety = {owner_error, parity_error, arb_error, sched_error};
  assign bank_init_done = bank_bus.init_done;

endmodule
