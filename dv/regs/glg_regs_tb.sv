module glg_regs_tb
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    // timing engine pins, registered here as at the top level
    input logic chirp_start,
    input logic frame_start,
    input logic [63:0] time_now,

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

    // group outputs of the partitions and the crossbar, already registered there
    input logic [NUM_PARTS-1:0][SAFE_PART_GROUPS-1:0] part_safety,
    input logic [SAFE_XBAR_GROUPS-1:0] xbar_safety,
    output safe_test_t safety_test,
    output logic safety_alarm,

    // modes seen by the units
    output part_cfg_t [NUM_PARTS-1:0] cfg_part,
    output part_cfg_t [NUM_PARTS-1:0] cfg_part_prev,
    output slot_entry_t [NUM_PARTS-1:0][SLOT_ENTRIES-1:0] cfg_slots,
    output port_cfg_t [NUM_PORTS-1:0] cfg_port,
    output logic cfg_frame_parity,
    output logic [NUM_CHANS-1:0] cfg_dram_enable,
    output dram_timing_t [NUM_CHANS-1:0] cfg_dram_timing,
    output logic [23:0] cfg_scrub_interval,
    output logic cfg_ecc_single_mask
);

  logic chirp_q;
  logic frame_q;
  logic [63:0] time_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chirp_q <= 1'b0;
      frame_q <= 1'b0;
      time_q  <= '0;
    end else begin
      chirp_q <= chirp_start;
      frame_q <= frame_start;
      time_q  <= time_now;
    end
  end

  glg_cfg_if cfg ();

  glg_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .chirp_start(chirp_q),
      .frame_start(frame_q),
      .time_now(time_q),
      .cfg(cfg),
      .init_done(init_done),
      .full_table(full_table),
      .handover_busy(handover_busy),
      .handover_done(handover_done),
      .port_evt(port_evt),
      .part_evt(part_evt),
      .chan_evt(chan_evt),
      .rd_bytes(rd_bytes),
      .wr_bytes(wr_bytes),
      .irq_error(irq_error),
      .irq_deadline(irq_deadline),
      .part_safety(part_safety),
      .xbar_safety(xbar_safety),
      .safety_test(safety_test),
      .safety_alarm(safety_alarm)
  );

  assign cfg_part = cfg.part;
  assign cfg_part_prev = cfg.part_prev;
  assign cfg_slots = cfg.slots;
  assign cfg_port = cfg.port;
  assign cfg_frame_parity = cfg.frame_parity;
  assign cfg_dram_enable = cfg.dram_enable;
  assign cfg_dram_timing = cfg.dram_timing;
  assign cfg_scrub_interval = cfg.scrub_interval;
  assign cfg_ecc_single_mask = cfg.ecc_single_mask;

endmodule
