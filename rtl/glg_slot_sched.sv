module glg_slot_sched
  import glg_pkg::*;
#(
    parameter int PART = 0
) (
    input logic clk,
    input logic rst_n,
    glg_cfg_if.unit cfg,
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

  localparam int LOCAL_DELAY = GRANT_LEAD - LOCAL_LEAD;
  localparam int GRANT_W = $bits(grant_t);
  localparam int STATE_W = SLOT_IDX_W + SLOT_DUR_W + QUAD_W + 1 + (LOCAL_DELAY + 1) * GRANT_W + NUM_PORTS + 1;
  localparam int INPUT_W = 2 + SLOT_IDX_W + SLOT_DUR_W + $bits(slot_entry_t);

  logic [SLOT_IDX_W-1:0] len_m1;
  logic [SLOT_DUR_W-1:0] dur_m1;
  slot_entry_t [SLOT_ENTRIES-1:0] table_now;

  assign len_m1 = cfg.part[PART].slot_len_m1;
  assign dur_m1 = cfg.part[PART].slot_dur_m1;
  assign table_now = cfg.slots[PART];

  // self-test request, registered once. QUAD serves only the ownership test.
  /* verilator lint_off UNUSEDSIGNAL */
  safe_test_t test_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic compare_inject;
  logic check_invert;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_q <= '0;
    end else begin
      test_q <= test;
    end
  end

  assign compare_inject = safe_test_hit(test_q, SAFE_TEST_COMPARE, SAFE_SCHED, PART_W'(PART));
  assign check_invert   = safe_test_hit(test_q, SAFE_TEST_PARITY, SAFE_PARITY, PART_W'(PART));

  // main copy, the only one that reads the table at its index
  logic [SLOT_IDX_W-1:0] table_read_index;
  slot_entry_t main_entry;
  logic [STATE_W-1:0] main_state;
  logic main_parity;

  assign main_entry = table_now[table_read_index];

  // Both copies are kept as instances of their own, because hierarchical synthesis flattens
  // modules of this size and would then share their logic.
  (* keep_hierarchy *)
  glg_slot_core #(
      .STATE_W(STATE_W)
  ) u_main (
      .clk(clk),
      .rst_n(rst_n),
      .chirp_start(chirp_start),
      .frame_start(frame_start),
      .len_m1(len_m1),
      .dur_m1(dur_m1),
      .slot_index(table_read_index),
      .entry(main_entry),
      .slots(table_now),
      .check_invert(check_invert),
      .grant(grant),
      .owns_any(owns_any),
      .local_grant(local_grant),
      .full_table(full_table),
      .state(main_state),
      .parity_flag(main_parity)
  );

  // copy, two cycles behind on the same inputs and reset
  logic copy_rst_n;
  logic copy_chirp_start;
  logic copy_frame_start;
  logic [SLOT_IDX_W-1:0] copy_len_m1;
  logic [SLOT_DUR_W-1:0] copy_dur_m1;
  slot_entry_t copy_entry;

  glg_lockstep_pipe #(
      .WIDTH(1),
      .DEPTH(LOCKSTEP_DELAY)
  ) u_copy_reset (
      .clk(clk),
      .in_value(rst_n),
      .out_value(copy_rst_n)
  );

  glg_lockstep_pipe #(
      .WIDTH(INPUT_W),
      .DEPTH(LOCKSTEP_DELAY)
  ) u_copy_inputs (
      .clk(clk),
      .in_value({chirp_start, frame_start, len_m1, dur_m1, main_entry}),
      .out_value({copy_chirp_start, copy_frame_start, copy_len_m1, copy_dur_m1, copy_entry})
  );

  // the copy's outputs reach the comparator through its compared vector only
  logic [SLOT_IDX_W-1:0] unused_copy_index;
  grant_t unused_copy_grant;
  logic [NUM_PORTS-1:0] unused_copy_owns_any;
  grant_t unused_copy_local_grant;
  logic unused_copy_full_table;
  logic [STATE_W-1:0] copy_state;
  logic copy_parity;

  // The copy loads its summary straight from the active table, which holds still from the
  // main copy's load to its own under the frame start spacing rule.
  (* keep_hierarchy *)
  glg_slot_core #(
      .STATE_W(STATE_W)
  ) u_copy (
      .clk(clk),
      .rst_n(copy_rst_n),
      .chirp_start(copy_chirp_start),
      .frame_start(copy_frame_start),
      .len_m1(copy_len_m1),
      .dur_m1(copy_dur_m1),
      .slot_index(unused_copy_index),
      .entry(copy_entry),
      .slots(table_now),
      .check_invert(1'b0),
      .grant(unused_copy_grant),
      .owns_any(unused_copy_owns_any),
      .local_grant(unused_copy_local_grant),
      .full_table(unused_copy_full_table),
      .state(copy_state),
      .parity_flag(copy_parity)
  );

  // comparison
  logic [STATE_W-1:0] main_state_late;
  logic mismatch;
  logic compare_enable;

  glg_lockstep_pipe #(
      .WIDTH(STATE_W),
      .DEPTH(LOCKSTEP_DELAY)
  ) u_main_state (
      .clk(clk),
      .in_value(main_state),
      .out_value(main_state_late)
  );

  glg_lockstep_cmp #(
      .WIDTH(STATE_W),
      .BASE (0)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .main_value(main_state_late),
      .copy_value(copy_state),
      .inject(compare_inject),
      .inject_index(test_q.index),
      .enable(compare_enable),
      .mismatch(mismatch)
  );

  // The copy's parity flag is registered, so it is taken under the comparator's enable of the
  // cycle before, which keeps out values that the copy's pipes held from before the reset.
  logic copy_checked;

  always_ff @(posedge clk) begin
    copy_checked <= compare_enable;
  end

  // group outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_error  <= 1'b0;
      parity_error <= 1'b0;
    end else begin
      sched_error  <= mismatch;
      parity_error <= main_parity || (copy_parity && copy_checked);
    end
  end

endmodule
