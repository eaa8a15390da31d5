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
    input logic [ROW_W-1:0] rsv_row,
    input logic [GRANULES-1:0] rsv_gmask,
    input logic ctx_atomic,
    input logic [GRANULES-1:0] ctx_operand,
    input logic rd_valid,
    input logic ack_valid,
    input logic rsv_rd_valid,
    input logic rmw_busy,
    input logic [ROW_W-1:0] rmw_row,
    input logic rmw_wr_ready,
    input logic [GRANULES-1:0] a_absorb,
    input logic scrub_valid,
    input logic scrub_tick
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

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
  assert property (cmd_valid && cmd_op == BANK_RMW_WRITE |-> rmw_busy && $past(rmw_wr_ready));

  rmw_write_distance :
  assert property (cmd_valid && cmd_op == BANK_RMW |=> !rmw_wr_ready);

  // the atomic result cannot include a reserved write absorbed in the cycle before the write
  rmw_write_after_operand_write :
  assert property (rsv_valid && rsv_write && rmw_busy && ctx_atomic && rsv_row == rmw_row
                   && (rsv_gmask & ctx_operand) != '0 |=> !(cmd_valid && cmd_op == BANK_RMW_WRITE));

  absorb_only_busy :
  assert property (a_absorb != '0 |-> $past(rmw_busy));

  // one result per bank cycle
  one_result :
  assert property ($onehot0({rd_valid, ack_valid, rsv_rd_valid}));

  scrub_ticks_when_free :
  assert property (scrub_tick |-> !init_busy);

  rsv_absorbed :
  cover property (a_absorb != '0);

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
    .rsv_row(rsv.row),
    .rsv_gmask(rsv.gmask),
    .ctx_atomic(ctx_atomic),
    .ctx_operand(ctx_operand),
    .rd_valid(rd_valid),
    .ack_valid(ack_valid),
    .rsv_rd_valid(rsv_rd_valid),
    .rmw_busy(rmw_busy),
    .rmw_row(rmw_row),
    .rmw_wr_ready(rmw_wr_ready),
    .a_absorb(a_absorb),
    .scrub_valid(scrub_valid),
    .scrub_tick(scrub_tick)
);
