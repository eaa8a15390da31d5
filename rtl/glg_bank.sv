module glg_bank
  import glg_pkg::*;
#(
    parameter int PART = 0
) (
    input logic clk,
    input logic rst_n,
    glg_cfg_if.unit cfg,
    glg_bank_if.bank bus,
    output event_t evt,

    // owners of bank cycle now + LOCAL_LEAD, and the ownership check
    input grant_t local_grant,
    input safe_test_t test,
    output logic owner_error
);

  // zero-fill after reset
  logic init_busy;
  logic [ROW_W-1:0] init_row;
  logic init_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_row  <= '0;
      init_done <= 1'b0;
    end else begin
      if (init_busy) begin
        init_row <= init_row + 1'b1;
        if (init_row == ROW_W'(ROWS - 1)) begin
          init_busy <= 1'b0;
        end
      end
      init_done <= !init_busy;
    end
  end

  assign bus.init_done = init_done;

  // scrub pacing, one access per quadrant per interval
  logic [SCRUB_INTERVAL_W-1:0] scrub_count;
  logic scrub_tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_count <= '0;
      scrub_tick  <= 1'b0;
    end else if (!init_done || cfg.scrub_interval == '0) begin
      scrub_count <= '0;
      scrub_tick  <= 1'b0;
    end else begin
      scrub_tick  <= scrub_count == '0;
      scrub_count <= (scrub_count >= cfg.scrub_interval - 1'b1) ? '0 : scrub_count + 1'b1;
    end
  end

  // quadrants
  logic [QUADS-1:0] amo_load;
  amo_op_e [QUADS-1:0] amo_op;
  logic [QUADS-1:0] amo_dword;
  logic [QUADS-1:0][SECTOR_LOG2-1:0] amo_offset;
  logic [QUADS-1:0][DATA_W-1:0] amo_wdata;
  logic [QUADS-1:0][DATA_W-1:0] amo_old_sector;
  logic [QUADS-1:0][DATA_W-1:0] amo_new_sector;
  logic [QUADS-1:0][BUSER_W-1:0] amo_old_value;
  logic [QUADS-1:0] amo_malformed;
  logic [QUADS-1:0] quad_evt_valid;
  logic [QUADS-1:0] quad_evt_single;
  logic [QUADS-1:0] quad_evt_double;
  logic [QUADS-1:0][ADDR_W-1:0] quad_evt_addr;
  logic [QUADS-1:0] quad_owner_test;
  logic [QUADS-1:0] quad_owner_error;

  // owners one cycle on, for the commands of the next bank cycle
  grant_t owner_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // the ownership test names no group or bit
  safe_test_t test_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_next <= '0;
      test_q <= '0;
      owner_error <= 1'b0;
    end else begin
      owner_next <= local_grant;
      test_q <= test;
      owner_error <= |quad_owner_error;
    end
  end

  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    assign quad_owner_test[q] = safe_test_hit(
        test_q, SAFE_TEST_OWNER, SAFE_OWNER, PART_W'(PART)
    ) && test_q.quad == QUAD_W'(q);

    glg_bank_quad #(
        .PART(PART),
        .QUAD(q)
    ) u_quad (
        .clk(clk),
        .rst_n(rst_n),
        .init_busy(init_busy),
        .init_row(init_row),
        .scrub_tick(scrub_tick),
        .cmd_valid(bus.cmd_valid[q]),
        .cmd(bus.cmd[q]),
        .rsv_valid(bus.rsv_valid[q]),
        .rsv(bus.rsv[q]),
        .rd_valid(bus.rd_valid[q]),
        .rd(bus.rd[q]),
        .ack_valid(bus.ack_valid[q]),
        .ack(bus.ack[q]),
        .rsv_rd_valid(bus.rsv_rd_valid[q]),
        .rsv_rd(bus.rsv_rd[q]),
        .rmw_busy(bus.rmw_busy[q]),
        .rmw_row(bus.rmw_row[q]),
        .rmw_wr_ready(bus.rmw_wr_ready[q]),
        .scrub_valid(bus.scrub_valid[q]),
        .scrub_row(bus.scrub_row[q]),
        .amo_load(amo_load[q]),
        .amo_op(amo_op[q]),
        .amo_dword(amo_dword[q]),
        .amo_offset(amo_offset[q]),
        .amo_wdata(amo_wdata[q]),
        .amo_old_sector(amo_old_sector[q]),
        .amo_new_sector(amo_new_sector[q]),
        .amo_old_value(amo_old_value[q]),
        .amo_malformed(amo_malformed[q]),
        .evt_valid(quad_evt_valid[q]),
        .evt_single(quad_evt_single[q]),
        .evt_double(quad_evt_double[q]),
        .evt_addr(quad_evt_addr[q]),
        .owner_valid(owner_next.valid[q]),
        .owner_port(owner_next.owner[q]),
        .owner_check(init_done),
        .owner_test(quad_owner_test[q]),
        .owner_error(quad_owner_error[q])
    );
  end

  glg_aou u_aou (
      .clk(clk),
      .load(amo_load),
      .op(amo_op),
      .dword(amo_dword),
      .offset(amo_offset),
      .wdata(amo_wdata),
      .old_sector(amo_old_sector),
      .new_sector(amo_new_sector),
      .old_value(amo_old_value),
      .malformed(amo_malformed)
  );

  // ecc events of the cycle, counted per class, with the address of the lowest quadrant
  logic [ECC_COUNT_W-1:0] single_count;
  logic [ECC_COUNT_W-1:0] double_count;
  logic [ADDR_W-1:0] first_addr;

  always_comb begin
    single_count = '0;
    double_count = '0;
    first_addr   = '0;
    for (int q = QUADS - 1; q >= 0; q--) begin
      single_count = single_count + ECC_COUNT_W'(quad_evt_single[q]);
      double_count = double_count + ECC_COUNT_W'(quad_evt_double[q]);
      if (quad_evt_valid[q]) begin
        first_addr = quad_evt_addr[q];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt <= '0;
      evt.ecc_single <= single_count;
      evt.ecc_double <= double_count;
      evt.addr <= first_addr;
    end
  end

endmodule
