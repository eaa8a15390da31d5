module glg_regs_flat
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apb4
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [REG_W-1:0] pwdata,
    input logic [REG_STRB_W-1:0] pstrb,
    output logic [REG_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    // timing engine
    input logic chirp_start,
    input logic frame_start,
    input logic [TIME_W-1:0] time_now,

    // modes
    output part_cfg_t [NUM_PARTS-1:0] part,
    output part_cfg_t [NUM_PARTS-1:0] part_prev,
    output slot_entry_t [NUM_PARTS-1:0][SLOT_ENTRIES-1:0] slots,
    output port_cfg_t [NUM_PORTS-1:0] port,
    output logic frame_parity,
    output logic [NUM_CHANS-1:0] dram_enable,
    output dram_timing_t [NUM_CHANS-1:0] dram_timing,
    output logic [23:0] scrub_interval,
    output logic ecc_single_mask,

    // status and events
    input logic init_done,
    input logic [NUM_PARTS-1:0] full_table,
    input logic [NUM_PARTS-1:0] handover_busy,
    input logic [NUM_PARTS-1:0] handover_done,
    input event_t [NUM_PORTS-1:0] port_evt,
    input event_t [NUM_PARTS-1:0] part_evt,
    input event_t [NUM_CHANS-1:0] chan_evt,
    input logic [NUM_PORTS-1:0][5:0] rd_bytes,
    input logic [NUM_PORTS-1:0][5:0] wr_bytes,

    output logic irq_error,
    output logic irq_deadline,

    // safety
    input logic [NUM_PARTS-1:0][SAFE_PART_GROUPS-1:0] part_safety,
    input logic [SAFE_XBAR_GROUPS-1:0] xbar_safety,
    output safe_test_t safety_test,
    output logic safety_alarm
);

  glg_cfg_if cfg ();

  assign part = cfg.part;
  assign part_prev = cfg.part_prev;
  assign slots = cfg.slots;
  assign port = cfg.port;
  assign frame_parity = cfg.frame_parity;
  assign dram_enable = cfg.dram_enable;
  assign dram_timing = cfg.dram_timing;
  assign scrub_interval = cfg.scrub_interval;
  assign ecc_single_mask = cfg.ecc_single_mask;

  glg_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .chirp_start  (chirp_start),
      .frame_start  (frame_start),
      .time_now     (time_now),
      .cfg          (cfg),
      .init_done    (init_done),
      .full_table   (full_table),
      .handover_busy(handover_busy),
      .handover_done(handover_done),
      .port_evt     (port_evt),
      .part_evt     (part_evt),
      .chan_evt     (chan_evt),
      .rd_bytes     (rd_bytes),
      .wr_bytes     (wr_bytes),
      .irq_error    (irq_error),
      .irq_deadline (irq_deadline),
      .part_safety  (part_safety),
      .xbar_safety  (xbar_safety),
      .safety_test  (safety_test),
      .safety_alarm (safety_alarm)
  );

endmodule
