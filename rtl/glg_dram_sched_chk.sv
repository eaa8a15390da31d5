module glg_dram_sched_chk
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic running,
    input logic drain,
    input logic req_ready,
    input logic row_issue,
    // addresses are checked by the dram model, only command and bank here
    /* verilator lint_off UNUSEDSIGNAL */
    input dram_row_t row_cmd,
    input logic col_issue,
    input dram_col_t col_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [DRAM_BANKS-1:0] open,
    input logic [DRAM_BANKS-1:0] act_ok,
    input logic [DRAM_BANKS-1:0] pre_ok,
    input logic [DRAM_BANKS-1:0] rcd_ok,
    input logic [3:0] rrd_ok,
    input logic faw_ok,
    input logic [3:0] ccd_ok,
    input logic [3:0] rd_ok,
    input logic wr_ok,
    input logic [DRAM_BANKS-1:0] recent_act,
    input logic ref_force,
    input logic [DRAM_BANK_W-1:0] ref_bank,
    input logic tag_full,
    input logic [DRAM_BANKS-1:0] bank_col_ok,
    input logic [DRAM_BANKS-1:0] bank_act_ok,
    input logic [DRAM_BANKS-1:0] bank_pre_ok,
    input logic [3:0] rd_group_ok,
    input logic [3:0] wr_group_ok,
    input logic init_pre,
    input logic rq_alloc,
    input logic wq_alloc,
    input logic [5:0] rq_used,
    input logic [5:0] wq_used,
    input logic wq_issue,
    input logic [7:0] wl,
    input logic pin_row_valid,
    input dram_row_t pin_row,
    input logic pin_col_valid,
    input dram_col_t pin_col,
    input logic pin_wdata_valid,
    input logic [DATA_W-1:0] pin_wdata,
    input logic [STRB_W-1:0] pin_wmask,
    input logic [HALVES-1:0] pin_wpoison
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // nothing moves while the channel is disabled
  a_ready_enabled :
  assert property (req_ready |-> enable);
  a_row_enabled :
  assert property (row_issue |-> enable);
  a_col_enabled :
  assert property (col_issue |-> enable);
  a_drain_enabled :
  assert property ($rose(drain) |-> $past(enable));

  // bank state rules
  a_col_open :
  assert property (col_issue |-> open[col_cmd.bank] && rcd_ok[col_cmd.bank]);
  a_act_closed :
  assert property (row_issue && row_cmd.cmd == ROW_ACT |-> running && act_ok[row_cmd.bank]);
  a_ref_closed :
  assert property (row_issue && row_cmd.cmd == ROW_REF |-> act_ok[row_cmd.bank]);
  a_pre_legal :
  assert property (row_issue && row_cmd.cmd == ROW_PRE && !init_pre
                   |-> open[row_cmd.bank] && pre_ok[row_cmd.bank]);
  a_pre_col_apart :
  assert property (row_issue && col_issue && row_cmd.cmd == ROW_PRE |-> row_cmd.bank != col_cmd.bank);
  a_no_col_before_run :
  assert property (!running |-> !col_issue);

  // the registered bank masks equal the masks of the current state
  logic [DRAM_BANKS-1:0] ref_hold;
  logic [DRAM_BANKS-1:0] group_act_ok;
  always_comb begin
    ref_hold = ref_force ? DRAM_BANKS'(1) << ref_bank : '0;
    for (int b = 0; b < DRAM_BANKS; b++) group_act_ok[b] = rrd_ok[b/4] && faw_ok;
  end

  a_col_mask :
  assert property (bank_col_ok == (rcd_ok & ~ref_hold));
  a_act_mask :
  assert property (bank_act_ok == (act_ok & group_act_ok & ~ref_hold & {DRAM_BANKS{running}}));
  a_pre_mask :
  assert property (bank_pre_ok == (pre_ok & open & ~recent_act & ~ref_hold));
  a_read_group_mask :
  assert property (rd_group_ok == (ccd_ok & rd_ok & {4{!tag_full}}));
  a_write_group_mask :
  assert property (wr_group_ok == (ccd_ok & {4{wr_ok}}));

  // buffers
  a_read_room :
  assert property (rq_alloc |-> rq_used < 6'd32);
  a_write_room :
  assert property (wq_alloc |-> wq_used < 6'd32);
  a_write_latency :
  assert property (wq_issue |-> wl >= 8'd2 && wl <= 8'd33);

  // pins idle at zero
  a_row_pins_idle :
  assert property (!pin_row_valid |-> pin_row == '0);
  a_col_pins_idle :
  assert property (!pin_col_valid |-> pin_col == '0);
  a_wdata_pins_idle :
  assert property (!pin_wdata_valid |-> pin_wdata == '0 && pin_wmask == '0 && pin_wpoison == '0);

endmodule

bind glg_dram_sched glg_dram_sched_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .running(running),
    .drain(drain),
    .req_ready(req.req_ready),
    .row_issue(row_issue),
    .row_cmd(row_cmd),
    .col_issue(col_issue),
    .col_cmd(col_cmd),
    .open(open),
    .act_ok(act_ok),
    .pre_ok(pre_ok),
    .rcd_ok(rcd_ok),
    .rrd_ok(rrd_ok),
    .faw_ok(faw_ok),
    .ccd_ok(ccd_ok),
    .rd_ok(rd_ok),
    .wr_ok(wr_ok),
    .recent_act(recent_act),
    .ref_force(ref_force),
    .ref_bank(ref_bank),
    .tag_full(tag_full),
    .bank_col_ok(bank_col_ok),
    .bank_act_ok(bank_act_ok),
    .bank_pre_ok(bank_pre_ok),
    .rd_group_ok(rd_group_ok),
    .wr_group_ok(wr_group_ok),
    .init_pre(init_pre),
    .rq_alloc(rq_alloc),
    .wq_alloc(wq_alloc),
    .rq_used(rq_used),
    .wq_used(wq_used),
    .wq_issue(wq_issue),
    .wl(timing.wl),
    .pin_row_valid(phy.row_valid),
    .pin_row(phy.row),
    .pin_col_valid(phy.col_valid),
    .pin_col(phy.col),
    .pin_wdata_valid(phy.wdata_valid),
    .pin_wdata(phy.wdata),
    .pin_wmask(phy.wmask),
    .pin_wpoison(phy.wpoison)
);
