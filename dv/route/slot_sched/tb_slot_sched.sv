module tb_slot_sched
  import glg_pkg::*;
#(
    parameter int PART = NUM_PARTS - 1
) (
    input logic clk,
    input logic rst_n,

    // timing engine pins
    input logic chirp_pin,
    input logic frame_pin,

    // shadow table, applied by a frame start when apply is set
    input slot_entry_t [SLOT_ENTRIES-1:0] shadow_slots,
    input logic [SLOT_IDX_W-1:0] shadow_len_m1,
    input logic [SLOT_DUR_W-1:0] shadow_dur_m1,
    input logic apply,

    // self-test request, one cycle, as glg_regs drives it
    input logic test_valid,
    input logic [1:0] test_mode,
    input logic [2:0] test_group,
    input logic [PART_W-1:0] test_part,
    input logic [SAFE_INDEX_W-1:0] test_index,

    // fault: one select line of the table read inverted
    input logic select_fault,
    input logic [2:0] select_line,

    output logic [QUADS-1:0] grant_valid,
    output logic [QUADS*PORT_W-1:0] grant_owner,
    output logic [QUADS-1:0] local_valid,
    output logic [QUADS*PORT_W-1:0] local_owner,
    output logic [NUM_PORTS-1:0] owns_any,
    output logic full_table,
    output logic sched_error,
    output logic parity_error,
    output logic [7:0] num_ports
);

  localparam logic [SLOT_IDX_W-1:0] LEN_RESET = '1;

  // empty entries whose check bit is the parity of the entry number
  function automatic slot_entry_t [SLOT_ENTRIES-1:0] empty_table();
    for (int e = 0; e < SLOT_ENTRIES; e++) begin
      empty_table[e] = '0;
      empty_table[e].check = ^6'(e);
    end
  endfunction

  // pins registered once, as at the top level
  logic chirp_q;
  logic frame_q;
  logic apply_q;
  slot_entry_t [SLOT_ENTRIES-1:0] slots_q;
  logic [SLOT_IDX_W-1:0] len_q;
  logic [SLOT_DUR_W-1:0] dur_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chirp_q <= 1'b0;
      frame_q <= 1'b0;
      apply_q <= 1'b0;
    end else begin
      chirp_q <= chirp_pin;
      frame_q <= frame_pin;
      apply_q <= frame_pin && apply;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_pin) begin
      slots_q <= shadow_slots;
      len_q   <= shadow_len_m1;
      dur_q   <= shadow_dur_m1;
    end
  end

  // active set, new from two cycles after the pin
  slot_entry_t [SLOT_ENTRIES-1:0] active_slots;
  logic [SLOT_IDX_W-1:0] active_len;
  logic [SLOT_DUR_W-1:0] active_dur;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_slots <= empty_table();
      active_len <= LEN_RESET;
      active_dur <= '0;
    end else if (frame_q && apply_q) begin
      active_slots <= slots_q;
      active_len <= len_q;
      active_dur <= dur_q;
    end
  end

  // other partitions see a different table, so a wrong index shows
  glg_cfg_if cfg ();

  always_comb begin
    cfg.part = '0;
    cfg.part_prev = '0;
    for (int k = 0; k < NUM_PARTS; k++) begin
      cfg.slots[k] = ~active_slots;
      cfg.part[k].slot_len_m1 = active_len ^ 6'd5;
      cfg.part[k].slot_dur_m1 = active_dur ^ 8'd3;
    end
    cfg.slots[PART] = active_slots;
    cfg.part[PART].slot_len_m1 = active_len;
    cfg.part[PART].slot_dur_m1 = active_dur;
  end

  assign cfg.port = '0;
  assign cfg.frame_parity = 1'b0;
  assign cfg.dram_enable = '0;
  assign cfg.dram_timing = '0;
  assign cfg.scrub_interval = '0;
  assign cfg.ecc_single_mask = 1'b0;

  grant_t grant;
  grant_t local_grant;
  safe_test_t test;

  always_comb begin
    test = '0;
    test.valid = test_valid;
    test.mode = safe_test_e'(test_mode);
    test.group = safe_group_e'(test_group);
    test.part = test_part;
    test.index = test_index;
  end

  glg_slot_sched #(
      .PART(PART)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .chirp_start(chirp_q),
      .frame_start(frame_q),
      .test(test),
      .grant(grant),
      .owns_any(owns_any),
      .local_grant(local_grant),
      .full_table(full_table),
      .sched_error(sched_error),
      .parity_error(parity_error)
  );

  assign grant_valid = grant.valid;
  assign grant_owner = grant.owner;
  assign local_valid = local_grant.valid;
  assign local_owner = local_grant.owner;
  assign num_ports = 8'(NUM_PORTS);

  // the index is still while the fault is applied, from one falling edge to the next
  always @(posedge select_fault) begin
    force u_dut.table_read_index = u_dut.u_main.slot_index ^ (SLOT_IDX_W'(1) << select_line);
  end

  always @(negedge select_fault) begin
    release u_dut.table_read_index;
  end

endmodule
