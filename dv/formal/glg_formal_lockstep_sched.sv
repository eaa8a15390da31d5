module glg_formal_lockstep_sched
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // modes and pulses
    input logic [SLOT_IDX_W-1:0] len_m1,
    input logic [SLOT_DUR_W-1:0] dur_m1,
    input slot_entry_t [SLOT_ENTRIES-1:0] slots,
    input logic chirp_start,
    input logic frame_start
);

  localparam int FRAME_GAP = 4;

  glg_cfg_if cfg ();

  always_comb begin
    cfg.part = '0;
    cfg.part_prev = '0;
    cfg.slots = '0;
    cfg.part[0].slot_len_m1 = len_m1;
    cfg.part[0].slot_dur_m1 = dur_m1;
    cfg.slots[0] = slots;
  end

  assign cfg.port = '0;
  assign cfg.frame_parity = 1'b0;
  assign cfg.dram_enable = '0;
  assign cfg.dram_timing = '0;
  assign cfg.scrub_interval = '0;
  assign cfg.ecc_single_mask = 1'b0;

  // unit under proof
  grant_t grant;
  grant_t local_grant;
  logic [NUM_PORTS-1:0] owns_any;
  logic full_table;
  logic sched_error;
  logic parity_error;

  glg_slot_sched #(
      .PART(0)
  ) u_slot_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .chirp_start(chirp_start),
      .frame_start(frame_start),
      .test('0),
      .grant(grant),
      .owns_any(owns_any),
      .local_grant(local_grant),
      .full_table(full_table),
      .sched_error(sched_error),
      .parity_error(parity_error)
  );

  // The active set changes only at the apply, in the cycle after the frame start reaches the
  // scheduler, or with a reset of the register block.
  slot_entry_t [SLOT_ENTRIES-1:0] slots_last;
  logic [SLOT_IDX_W-1:0] len_last;
  logic [SLOT_DUR_W-1:0] dur_last;
  logic [FRAME_GAP-2:0] frame_history;
  logic rst_last;
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    slots_last <= slots;
    len_last <= len_m1;
    dur_last <= dur_m1;
    frame_history <= {frame_history[FRAME_GAP-3:0], frame_start};
    rst_last <= rst_n;
    if (!rst_n) begin
      checking <= 1'b1;
    end
  end

  always_comb begin
    for (int e = 0; e < SLOT_ENTRIES; e++) begin
      assume (slot_entry_ok(slots[e], SLOT_IDX_W'(e)));
    end
    if (rst_last && !frame_history[0]) begin
      assume (slots == slots_last && len_m1 == len_last && dur_m1 == dur_last);
    end
    if (frame_start) begin
      assume (frame_history == '0);
    end
  end

`ifndef GLG_FAULT_COVER
  // proved
  always_comb begin
    if (checking) begin
      assert (!u_slot_sched.mismatch);
      assert (!sched_error);
      assert (!parity_error);
    end
  end
`endif

  // reachability: a full table applied, and with a free main slot index both errors
  always_comb begin
    if (checking && rst_n) begin
      cover (full_table && owns_any != '0);
`ifdef GLG_FAULT_COVER
      cover (sched_error);
      cover (parity_error);
`endif
    end
  end

endmodule
