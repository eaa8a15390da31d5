module glg_bank_flat
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [23:0] scrub_interval,

    // commands from the quadrant arbiter
    input logic [QUADS-1:0] cmd_valid,
    input bank_cmd_t [QUADS-1:0] cmd,
    input logic [QUADS-1:0] rsv_valid,
    input rsv_req_t [QUADS-1:0] rsv,

    // results
    output logic [QUADS-1:0] rd_valid,
    output bank_rd_t [QUADS-1:0] rd,
    output logic [QUADS-1:0] ack_valid,
    output bank_ack_t [QUADS-1:0] ack,
    output logic [QUADS-1:0] rsv_rd_valid,
    output rsv_rsp_t [QUADS-1:0] rsv_rd,
    output logic [QUADS-1:0] rmw_busy,
    output logic [QUADS-1:0][ROW_W-1:0] rmw_row,
    output logic [QUADS-1:0] rmw_wr_ready,
    output logic [QUADS-1:0] scrub_valid,
    output logic [QUADS-1:0][ROW_W-1:0] scrub_row,
    output logic init_done,

    output event_t evt,

    input grant_t local_grant,
    input safe_test_t test,
    output logic owner_error
);

  glg_cfg_if cfg ();
  glg_bank_if bus ();

  // the scrub interval comes from a port, the rest is never read
  always_comb begin
    cfg.part = '0;
    cfg.part_prev = '0;
    cfg.slots = '0;
    cfg.port = '0;
    cfg.frame_parity = 1'b0;
    cfg.dram_enable = '0;
    cfg.dram_timing = '0;
    cfg.scrub_interval = scrub_interval;
    cfg.ecc_single_mask = 1'b0;
  end

  assign bus.cmd_valid = cmd_valid;
  assign bus.cmd = cmd;
  assign bus.rsv_valid = rsv_valid;
  assign bus.rsv = rsv;
  assign rd_valid = bus.rd_valid;
  assign rd = bus.rd;
  assign ack_valid = bus.ack_valid;
  assign ack = bus.ack;
  assign rsv_rd_valid = bus.rsv_rd_valid;
  assign rsv_rd = bus.rsv_rd;
  assign rmw_busy = bus.rmw_busy;
  assign rmw_row = bus.rmw_row;
  assign rmw_wr_ready = bus.rmw_wr_ready;
  assign scrub_valid = bus.scrub_valid;
  assign scrub_row = bus.scrub_row;
  assign init_done = bus.init_done;

  glg_bank #(
      .PART(0)
  ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .bus  (bus),
      .evt  (evt),
      .local_grant(local_grant),
      .test(test),
      .owner_error(owner_error)
  );

endmodule
