module glg_bank_chk
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_busy,
    input logic cmd_valid,
    input bank_op_e cmd_op,
    input logic [ROW_W-1:0] cmd_row,
    input logic rsv_valid,
    input logic rsv_write,
    input logic ctx_atomic,
    input logic [GRANULES-1:0] ctx_operand,
    input logic rd_valid,
    input logic ack_valid,
    input logic rsv_rd_valid,
    input logic rmw_busy,
    input logic [ROW_W-1:0] rmw_row,
    input logic rmw_wr_ready,
    input logic [GRANULES-1:0] a_absorb,
    input logic [GRANULES-1:0] a_we,
    input logic scrub_valid,
    input logic scrub_tick,
    input logic owner_check,
    input logic owner_test,
    input logic owner_error
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A $past value in the first cycle after a reset of one cycle still comes from before the
  // reset, so the properties that sample the cycle before are off in that cycle.
  logic past_rst_n;

  always_ff @(posedge clk) begin
    past_rst_n <= rst_n;
  end

  // a reserved access owns its bank cycle
  reserved_exclusive :
  assert property (!(cmd_valid && rsv_valid));

  quiet_during_init :
  assert property (init_busy |-> !cmd_valid && !rsv_valid);

  // the rmw row is closed to every other best-effort access
  busy_row_closed :
  assert property (rmw_busy && cmd_valid && cmd_op != BANK_RMW_WRITE |-> cmd_row != rmw_row);

  one_rmw :
  assert property (rmw_busy && cmd_valid |-> cmd_op != BANK_RMW);

  rmw_write_in_order :
  assert property (disable iff (!rst_n || !past_rst_n)
      cmd_valid && cmd_op == BANK_RMW_WRITE |-> rmw_busy && $past(
      rmw_wr_ready
  ));

  rmw_write_distance :
  assert property (cmd_valid && cmd_op == BANK_RMW |=> !rmw_wr_ready);

  // a reserved write in the bank cycle before an atomic's write is ordered after the atomic
  late_rsv_write_kept :
  assert property (cmd_valid && cmd_op == BANK_RMW_WRITE && ctx_atomic |=> (a_we & $past(
      a_absorb
  )) == '0);

  // one result per bank cycle
  one_result :
  assert property ($onehot0({rd_valid, ack_valid, rsv_rd_valid}));

  scrub_ticks_when_free :
  assert property (scrub_tick |-> !init_busy);

  // fault-injection tests raise ownership errors on purpose, and the bank bench drives
  // grants that do not match its reserved accesses
  bit faults_expected;

  initial faults_expected = $test$plusargs("glg_faults") || $test$plusargs("glg_free_grants");

  // The ownership self-test inverts the check of the next access, which is seen one cycle
  // late, so a test also takes the access of the cycle before it. Only that access may report.
  logic owner_access;
  logic owner_test_armed;
  logic owner_test_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_access <= 1'b0;
      owner_test_armed <= 1'b0;
      owner_test_due <= 1'b0;
    end else begin
      owner_access <= owner_check && (rsv_valid || cmd_valid);
      owner_test_armed <= (owner_test_armed || owner_test) && !owner_access;
      owner_test_due <= (owner_test_armed || owner_test) && owner_access;
    end
  end

  no_owner_error :
  assert property (disable iff (!rst_n || faults_expected) owner_error |-> owner_test_due);

  rsv_absorbed :
  cover property (a_absorb != '0);

  late_rsv_operand_write :
  cover property (cmd_valid && cmd_op == BANK_RMW_WRITE && ctx_atomic && (a_absorb & ctx_operand) != '0);

  scrub_issued :
  cover property (scrub_valid ##1 !scrub_valid);

  rsv_write_seen :
  cover property (rsv_valid && rsv_write);

endmodule

bind glg_bank_quad glg_bank_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_busy(init_busy),
    .cmd_valid(cmd_valid),
    .cmd_op(cmd.op),
    .cmd_row(cmd.row),
    .rsv_valid(rsv_valid),
    .rsv_write(rsv.write),
    .ctx_atomic(ctx_atomic),
    .ctx_operand(ctx_operand),
    .rd_valid(rd_valid),
    .ack_valid(ack_valid),
    .rsv_rd_valid(rsv_rd_valid),
    .rmw_busy(rmw_busy),
    .rmw_row(rmw_row),
    .rmw_wr_ready(rmw_wr_ready),
    .a_absorb(a_absorb),
    .a_we(a_we),
    .scrub_valid(scrub_valid),
    .scrub_tick(scrub_tick),
    .owner_check(owner_check),
    .owner_test(owner_test),
    .owner_error(owner_error)
);
