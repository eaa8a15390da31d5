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

    output logic [QUADS-1:0] grant_valid,
    output logic [QUADS*PORT_W-1:0] grant_owner,
    output logic [QUADS-1:0] local_valid,
    output logic [QUADS*PORT_W-1:0] local_owner,
    output logic [NUM_PORTS-1:0] owns_any,
    output logic full_table,
    output logic [7:0] num_ports
);

  localparam logic [SLOT_IDX_W-1:0] LEN_RESET = '1;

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
      active_slots <= '0;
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

  glg_slot_sched #(
      .PART(PART)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .chirp_start(chirp_q),
      .frame_start(frame_q),
      .grant(grant),
      .owns_any(owns_any),
      .local_grant(local_grant),
      .full_table(full_table)
  );

  assign grant_valid = grant.valid;
  assign grant_owner = grant.owner;
  assign local_valid = local_grant.valid;
  assign local_owner = local_grant.owner;
  assign num_ports = 8'(NUM_PORTS);

endmodule
