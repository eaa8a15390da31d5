module glg_dram_bank
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // the timing set is passed whole, and the refresh and latency fields are used elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input dram_timing_t timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [9:0] wr_to_pre,
    input logic [9:0] wr_to_rd_s,
    input logic [9:0] wr_to_rd_l,

    // commands issued this cycle
    input logic row_issue,
    input dram_row_t row_cmd,
    input logic col_issue,
    // the column address does not change bank state
    /* verilator lint_off UNUSEDSIGNAL */
    input dram_col_t col_cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    // bank state
    output logic [DRAM_BANKS-1:0] open,
    output logic [DRAM_BANKS-1:0][DRAM_ROW_W-1:0] open_row,
    output logic [DRAM_BANKS-1:0] act_ok,
    output logic [DRAM_BANKS-1:0] pre_ok,
    output logic [DRAM_BANKS-1:0] rcd_ok,

    // channel and bank-group state
    output logic [3:0] rrd_ok,
    output logic faw_ok,
    output logic [3:0] ccd_ok,
    output logic [3:0] rd_ok,
    output logic wr_ok,

    // the same state in the next cycle, after the commands of this one
    output logic [DRAM_BANKS-1:0] open_next,
    output logic [DRAM_BANKS-1:0] act_ok_next,
    output logic [DRAM_BANKS-1:0] pre_ok_next,
    output logic [DRAM_BANKS-1:0] rcd_ok_next,
    output logic [3:0] rrd_ok_next,
    output logic faw_ok_next,
    output logic [3:0] ccd_ok_next,
    output logic [3:0] rd_ok_next,
    output logic wr_ok_next
);

  localparam int CNT_W = 10;
  localparam int GROUPS = 4;
  localparam int FAW_SLOTS = 4;

  typedef logic [CNT_W-1:0] count_t;

  function automatic count_t later(count_t current, count_t delay);
    count_t loaded;
    loaded = (delay == '0) ? '0 : delay - 1'b1;
    return (loaded > current) ? loaded : current;
  endfunction

  function automatic count_t tick(count_t current);
    return (current == '0) ? '0 : current - 1'b1;
  endfunction

  count_t act_count[DRAM_BANKS];
  count_t pre_count[DRAM_BANKS];
  count_t rcd_count[DRAM_BANKS];
  logic [DRAM_BANKS-1:0] ap_pending;
  count_t rrd_count[GROUPS];
  count_t faw_count[FAW_SLOTS];
  count_t ccd_count[GROUPS];
  count_t wtr_count[GROUPS];
  count_t rtw_count;

  logic act_like;
  logic [1:0] row_group;
  logic [1:0] col_group;
  logic [FAW_SLOTS-1:0] faw_free;
  logic [FAW_SLOTS-1:0] faw_take;

  assign act_like  = row_issue && (row_cmd.cmd == ROW_ACT || row_cmd.cmd == ROW_REF);
  assign row_group = row_cmd.bank[3:2];
  assign col_group = col_cmd.bank[3:2];

  count_t act_next[DRAM_BANKS];
  count_t pre_next[DRAM_BANKS];
  count_t rcd_next[DRAM_BANKS];
  logic [DRAM_BANKS-1:0] ap_next;
  logic [DRAM_BANKS-1:0][DRAM_ROW_W-1:0] open_row_next;

  // per-bank timers
  always_comb begin
    for (int b = 0; b < DRAM_BANKS; b++) begin
      count_t act_base;
      count_t pre_base;
      count_t pre_act;
      logic   row_here;
      logic   col_here;

      // Every candidate load is formed before the command is known and
      // the command only selects, to keep the decision off the compares.
      act_base = tick(act_count[b]);
      pre_base = tick(pre_count[b]);
      pre_act = later(pre_base, count_t'(timing.t_ras));
      rcd_next[b] = tick(rcd_count[b]);
      row_here = row_issue && row_cmd.bank == 4'(b);
      col_here = col_issue && col_cmd.bank == 4'(b);
      open_next[b] = open[b];
      open_row_next[b] = open_row[b];
      ap_next[b] = ap_pending[b];

      // auto-precharge starts on the first cycle a precharge would be legal
      if (ap_pending[b] && pre_count[b] == '0) begin
        ap_next[b] = 1'b0;
        act_base   = later(act_base, count_t'(timing.t_rp));
      end

      act_next[b] = act_base;
      pre_next[b] = pre_base;
      if (row_here) begin
        unique case (row_cmd.cmd)
          ROW_ACT: begin
            open_next[b] = 1'b1;
            open_row_next[b] = row_cmd.row;
            act_next[b] = later(act_base, count_t'(timing.t_rc));
            pre_next[b] = pre_act;
            rcd_next[b] = later(rcd_next[b], count_t'(timing.t_rcd));
          end
          ROW_PRE: begin
            open_next[b] = 1'b0;
            act_next[b]  = later(act_base, count_t'(timing.t_rp));
          end
          ROW_REF: begin
            act_next[b] = later(act_base, timing.t_rfcpb);
          end
          default: ;
        endcase
      end

      if (col_here) begin
        if (row_here && row_cmd.cmd == ROW_ACT) begin
          pre_next[b] = col_cmd.write ? later(pre_act, wr_to_pre) :
              later(pre_act, count_t'(timing.t_rtp));
        end else begin
          pre_next[b] = col_cmd.write ? later(pre_base, wr_to_pre) :
              later(pre_base, count_t'(timing.t_rtp));
        end
        if (col_cmd.auto_pre) begin
          open_next[b] = 1'b0;
          ap_next[b]   = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
      ap_pending <= '0;
      for (int b = 0; b < DRAM_BANKS; b++) begin
        act_count[b] <= '0;
        pre_count[b] <= '0;
        rcd_count[b] <= '0;
        open_row[b]  <= '0;
      end
    end else begin
      open <= open_next;
      ap_pending <= ap_next;
      for (int b = 0; b < DRAM_BANKS; b++) begin
        act_count[b] <= act_next[b];
        pre_count[b] <= pre_next[b];
        rcd_count[b] <= rcd_next[b];
        open_row[b]  <= open_row_next[b];
      end
    end
  end

  // activate window slots
  always_comb begin
    for (int s = 0; s < FAW_SLOTS; s++) faw_free[s] = faw_count[s] == '0;
    faw_take = '0;
    for (int s = FAW_SLOTS - 1; s >= 0; s--) begin
      if (faw_free[s]) faw_take = FAW_SLOTS'(1) << s;
    end
  end

  count_t rrd_next[GROUPS];
  count_t ccd_next[GROUPS];
  count_t wtr_next[GROUPS];
  count_t faw_next[FAW_SLOTS];
  count_t rtw_next;

  // channel timers
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      rrd_next[g] = tick(rrd_count[g]);
      ccd_next[g] = tick(ccd_count[g]);
      wtr_next[g] = tick(wtr_count[g]);
      if (act_like) begin
        rrd_next[g] = (row_group == 2'(g)) ? later(rrd_next[g], count_t'(timing.t_rrd_l)) :
            later(rrd_next[g], count_t'(timing.t_rrd_s));
      end
      if (col_issue) begin
        ccd_next[g] = (col_group == 2'(g)) ? later(ccd_next[g], count_t'(timing.t_ccd_l)) :
            later(ccd_next[g], count_t'(timing.t_ccd_s));
        if (col_cmd.write) begin
          wtr_next[g] = (col_group == 2'(g)) ? later(wtr_next[g], wr_to_rd_l) :
              later(wtr_next[g], wr_to_rd_s);
        end
      end
    end

    for (int s = 0; s < FAW_SLOTS; s++) begin
      faw_next[s] = (act_like && faw_take[s]) ? later('0, count_t'(timing.t_faw)) :
          tick(faw_count[s]);
    end

    rtw_next = (col_issue && !col_cmd.write) ? later(tick(rtw_count), count_t'(timing.t_rtw)) :
        tick(rtw_count);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < GROUPS; g++) begin
        rrd_count[g] <= '0;
        ccd_count[g] <= '0;
        wtr_count[g] <= '0;
      end
      for (int s = 0; s < FAW_SLOTS; s++) faw_count[s] <= '0;
      rtw_count <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        rrd_count[g] <= rrd_next[g];
        ccd_count[g] <= ccd_next[g];
        wtr_count[g] <= wtr_next[g];
      end
      for (int s = 0; s < FAW_SLOTS; s++) faw_count[s] <= faw_next[s];
      rtw_count <= rtw_next;
    end
  end

  always_comb begin
    for (int b = 0; b < DRAM_BANKS; b++) begin
      act_ok[b] = act_count[b] == '0 && !ap_pending[b] && !open[b];
      pre_ok[b] = pre_count[b] == '0;
      rcd_ok[b] = rcd_count[b] == '0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      rrd_ok[g] = rrd_count[g] == '0;
      ccd_ok[g] = ccd_count[g] == '0;
      rd_ok[g]  = wtr_count[g] == '0;
    end
    faw_ok = |faw_free;
    wr_ok  = rtw_count == '0;
  end

  always_comb begin
    faw_ok_next = 1'b0;
    for (int b = 0; b < DRAM_BANKS; b++) begin
      act_ok_next[b] = act_next[b] == '0 && !ap_next[b] && !open_next[b];
      pre_ok_next[b] = pre_next[b] == '0;
      rcd_ok_next[b] = rcd_next[b] == '0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      rrd_ok_next[g] = rrd_next[g] == '0;
      ccd_ok_next[g] = ccd_next[g] == '0;
      rd_ok_next[g]  = wtr_next[g] == '0;
    end
    for (int s = 0; s < FAW_SLOTS; s++) faw_ok_next = faw_ok_next || faw_next[s] == '0;
    wr_ok_next = rtw_next == '0;
  end

endmodule
