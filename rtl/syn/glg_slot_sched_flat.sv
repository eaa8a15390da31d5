module glg_slot_sched_flat
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // partition 0 slot table and timing
    input logic [SLOT_IDX_W-1:0] slot_len_m1,
    input logic [SLOT_DUR_W-1:0] slot_dur_m1,
    input slot_entry_t [SLOT_ENTRIES-1:0] slots,
    input logic chirp_start,
    input logic frame_start,
    input safe_test_t test,

    output grant_t grant,
    output logic [NUM_PORTS-1:0] owns_any,
    output grant_t local_grant,
    output logic full_table,
    output logic sched_error,
    output logic parity_error
);

  glg_cfg_if cfg ();

  // partition 0 fields come from the ports, the rest are never read
  always_comb begin
    cfg.part = '0;
    cfg.part[0].slot_len_m1 = slot_len_m1;
    cfg.part[0].slot_dur_m1 = slot_dur_m1;
    cfg.part_prev = '0;
    cfg.slots = '0;
    cfg.slots[0] = slots;
    cfg.port = '0;
    cfg.frame_parity = 1'b0;
    cfg.dram_enable = '0;
    cfg.dram_timing = '0;
    cfg.scrub_interval = '0;
    cfg.ecc_single_mask = 1'b0;
  end

  glg_slot_sched #(
      .PART(0)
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

endmodule
