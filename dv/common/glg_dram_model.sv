module glg_dram_model
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input dram_timing_t timing,

    // channel pins
    input logic dram_row_valid,
    input logic [1:0] dram_row_cmd,
    input logic [DRAM_BANK_W-1:0] dram_row_bank,
    input logic [DRAM_ROW_W-1:0] dram_row_addr,
    input logic dram_col_valid,
    input logic dram_col_write,
    input logic dram_col_ap,
    input logic [DRAM_BANK_W-1:0] dram_col_bank,
    input logic [DRAM_COL_W-1:0] dram_col_addr,
    input logic dram_wvalid,
    input logic [DATA_W-1:0] dram_wdata,
    input logic [STRB_W-1:0] dram_wmask,
    input logic [HALVES-1:0] dram_wpoison,
    output logic dram_rvalid,
    output logic [DATA_W-1:0] dram_rdata,
    output logic [HALVES-1:0] dram_rerr,

    // backdoor
    input logic [1:0] bd_op,
    input logic [DSEC_W-1:0] bd_dsec,
    input logic [DATA_W-1:0] bd_data,
    input logic [HALVES-1:0] bd_poison,
    input logic [HALVES-1:0] bd_halves,
    input logic bd_clear,
    output logic [DATA_W-1:0] bd_rdata,
    output logic [HALVES-1:0] bd_rpoison,
    output logic [HALVES-1:0] bd_rerr,

    // status
    output logic [31:0] violations,
    output logic [ 7:0] first_violation,
    output logic [63:0] data_cycles,
    output logic [63:0] cycle_count
);

  typedef enum logic [1:0] {
    BD_NONE = 2'd0,
    BD_WRITE = 2'd1,
    BD_SET_ERROR = 2'd2,
    BD_CLEAR_ERROR = 2'd3
  } bd_op_e;

  typedef enum logic [7:0] {
    V_NONE = 8'd0,
    V_UNINIT = 8'd1,
    V_ACT_OPEN = 8'd2,
    V_REF_OPEN = 8'd3,
    V_COL_CLOSED = 8'd4,
    V_RCD = 8'd5,
    V_RP = 8'd6,
    V_RAS = 8'd7,
    V_RC = 8'd8,
    V_RRD_S = 8'd9,
    V_RRD_L = 8'd10,
    V_FAW = 8'd11,
    V_CCD_S = 8'd12,
    V_CCD_L = 8'd13,
    V_WTR_S = 8'd14,
    V_WTR_L = 8'd15,
    V_RTW = 8'd16,
    V_WR = 8'd17,
    V_RTP = 8'd18,
    V_RFC = 8'd19,
    V_REFRESH = 8'd20,
    V_WDATA_MISSING = 8'd21,
    V_WDATA_EXTRA = 8'd22,
    V_BUS = 8'd23
  } violation_e;

  typedef enum logic [1:0] {
    BANK_UNKNOWN,
    BANK_CLOSED,
    BANK_OPEN
  } bank_state_e;

  localparam longint NEVER = -64'sd1000000;
  localparam int GROUPS = 4;

  // contents survive reset, with poison and read error per 16-byte half
  bit [DATA_W-1:0] mem[bit [DSEC_W-1:0]];
  bit [HALVES-1:0] stored_poison[bit [DSEC_W-1:0]];
  bit [HALVES-1:0] read_error[bit [DSEC_W-1:0]];

  // bank and channel state
  bank_state_e state[DRAM_BANKS];
  bit awaiting_pre[DRAM_BANKS];
  logic [DRAM_ROW_W-1:0] row[DRAM_BANKS];
  longint act_time[DRAM_BANKS];
  longint pre_time[DRAM_BANKS];
  longint ref_time[DRAM_BANKS];
  longint rd_time[DRAM_BANKS];
  longint wr_time[DRAM_BANKS];
  longint deadline[DRAM_BANKS];
  longint group_act[GROUPS];
  longint group_col[GROUPS];
  longint group_wr[GROUPS];
  longint last_rd;
  longint act_window[$];

  typedef struct {
    longint due;
    logic [DSEC_W-1:0] dsec;
  } write_slot_t;

  typedef struct {
    longint due;
    logic [DATA_W-1:0] data;
    logic [HALVES-1:0] err;
  } read_slot_t;

  write_slot_t write_pending[$];
  read_slot_t read_pending[$];

  longint now;
  longint refresh_window;

  initial begin
    violations = '0;
    first_violation = V_NONE;
    data_cycles = '0;
    cycle_count = '0;
    now = 0;
    power_up();
  end

  function automatic void flag(violation_e code, string what);
    violations = violations + 1;
    if (first_violation == V_NONE) first_violation = code;
    $error("dram model: %s at cycle %0d", what, now);
  endfunction

  function automatic logic [DSEC_W-1:0] sector_of(logic [DRAM_BANK_W-1:0] bank,
                                                  logic [DRAM_COL_W-1:0] col);
    logic [ DRAM_ROW_W-1:0] open_row;
    logic [DRAM_BANK_W-1:0] tile;
    open_row = row[bank];
    tile = {bank[1:0], bank[3:2]};
    for (int b = 0; b < DRAM_ROW_W; b++) tile[b%DRAM_BANK_W] ^= open_row[b];
    return {open_row, tile, col};
  endfunction

  function automatic void check_after(longint since, longint gap, violation_e code, string what);
    if (now - since < gap) flag(code, what);
  endfunction

  // activate and refresh share the rrd and faw rules
  function automatic void check_act_window(logic [DRAM_BANK_W-1:0] bank);
    for (int g = 0; g < GROUPS; g++) begin
      if (g == int'(bank[3:2]))
        check_after(group_act[g], longint'(timing.t_rrd_l), V_RRD_L, "tRRD_L");
      else check_after(group_act[g], longint'(timing.t_rrd_s), V_RRD_S, "tRRD_S");
    end
    if (act_window.size() == 4) check_after(act_window[0], longint'(timing.t_faw), V_FAW, "tFAW");
  endfunction

  function automatic void note_act(logic [DRAM_BANK_W-1:0] bank);
    group_act[bank[3:2]] = now;
    act_window.push_back(now);
    if (act_window.size() > 4) void'(act_window.pop_front());
  endfunction

  function automatic void row_command(row_cmd_e cmd, logic [DRAM_BANK_W-1:0] bank,
                                      logic [DRAM_ROW_W-1:0] addr);
    unique case (cmd)
      ROW_ACT: begin
        if (awaiting_pre[bank]) flag(V_UNINIT, "ACT before the initial precharge");
        else if (state[bank] == BANK_OPEN) flag(V_ACT_OPEN, "ACT to an open bank");
        check_after(pre_time[bank], longint'(timing.t_rp), V_RP, "tRP before ACT");
        check_after(act_time[bank], longint'(timing.t_rc), V_RC, "tRC");
        check_after(ref_time[bank], longint'(timing.t_rfcpb), V_RFC, "tRFCpb before ACT");
        check_act_window(bank);
        note_act(bank);
        state[bank] = BANK_OPEN;
        row[bank] = addr;
        act_time[bank] = now;
      end
      ROW_PRE: begin
        if (state[bank] == BANK_OPEN) begin
          check_after(act_time[bank], longint'(timing.t_ras), V_RAS, "tRAS");
          check_after(rd_time[bank], longint'(timing.t_rtp), V_RTP, "tRTP");
          check_after(wr_time[bank], longint'(timing.wl) + 1 + longint'(timing.t_wr), V_WR, "tWR");
          pre_time[bank] = now;
        end else if (state[bank] == BANK_UNKNOWN) begin
          pre_time[bank] = now;
        end
        if (awaiting_pre[bank]) deadline[bank] = now + refresh_window;
        awaiting_pre[bank] = 1'b0;
        state[bank] = BANK_CLOSED;
      end
      ROW_REF: begin
        if (awaiting_pre[bank]) flag(V_UNINIT, "REF before the initial precharge");
        else if (state[bank] == BANK_OPEN) flag(V_REF_OPEN, "REF to an open bank");
        check_after(pre_time[bank], longint'(timing.t_rp), V_RP, "tRP before REF");
        check_after(ref_time[bank], longint'(timing.t_rfcpb), V_RFC, "tRFCpb before REF");
        check_act_window(bank);
        note_act(bank);
        ref_time[bank] = now;
        deadline[bank] = now + refresh_window;
      end
      default: ;
    endcase
  endfunction

  function automatic void col_command(logic write, logic ap, logic [DRAM_BANK_W-1:0] bank,
                                      logic [DRAM_COL_W-1:0] col);
    logic [DSEC_W-1:0] sector;
    read_slot_t read_slot;
    write_slot_t write_slot;
    if (awaiting_pre[bank]) flag(V_UNINIT, "column command before the initial precharge");
    else if (state[bank] == BANK_CLOSED) flag(V_COL_CLOSED, "column command to a closed bank");
    check_after(act_time[bank], longint'(timing.t_rcd), V_RCD, "tRCD");
    for (int g = 0; g < GROUPS; g++) begin
      if (g == int'(bank[3:2]))
        check_after(group_col[g], longint'(timing.t_ccd_l), V_CCD_L, "tCCD_L");
      else check_after(group_col[g], longint'(timing.t_ccd_s), V_CCD_S, "tCCD_S");
    end
    sector = sector_of(bank, col);
    if (write) begin
      check_after(last_rd, longint'(timing.t_rtw), V_RTW, "tRTW");
      write_slot.due  = now + longint'(timing.wl);
      write_slot.dsec = sector;
      write_pending.push_back(write_slot);
      wr_time[bank] = now;
      group_wr[bank[3:2]] = now;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (g == int'(bank[3:2])) begin
          check_after(group_wr[g], longint'(timing.wl) + 1 + longint'(timing.t_wtr_l), V_WTR_L,
                      "tWTR_L");
        end else begin
          check_after(group_wr[g], longint'(timing.wl) + 1 + longint'(timing.t_wtr_s), V_WTR_S,
                      "tWTR_S");
        end
      end
      read_slot.due = now + longint'(timing.rl) - 1;
      read_slot.data = mem.exists(sector) ? mem[sector] : '0;
      read_slot.err = (stored_poison.exists(sector) ? stored_poison[sector] : '0) |
          (read_error.exists(sector) ? read_error[sector] : '0);
      read_pending.push_back(read_slot);
      rd_time[bank] = now;
      last_rd = now;
    end
    group_col[bank[3:2]] = now;
    if (ap && state[bank] == BANK_OPEN) begin
      longint start;
      start = write ? now + longint'(timing.wl) + 1 + longint'(timing.t_wr) : now + longint'(timing.t_rtp);
      if (act_time[bank] + longint'(timing.t_ras) > start)
        start = act_time[bank] + longint'(timing.t_ras);
      pre_time[bank] = start;
      state[bank] = BANK_CLOSED;
    end
  endfunction

  function automatic void power_up();
    for (int b = 0; b < DRAM_BANKS; b++) begin
      state[b] = BANK_UNKNOWN;
      awaiting_pre[b] = 1'b1;
      row[b] = '0;
      act_time[b] = NEVER;
      pre_time[b] = NEVER;
      ref_time[b] = NEVER;
      rd_time[b] = NEVER;
      wr_time[b] = NEVER;
      deadline[b] = NEVER;
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_act[g] = NEVER;
      group_col[g] = NEVER;
      group_wr[g]  = NEVER;
    end
    last_rd = NEVER;
    act_window.delete();
    write_pending.delete();
    read_pending.delete();
  endfunction

  // The device is not reset with the block. Its banks and command times are kept, so that the
  // commands after the reset are checked against those before it.
  function automatic void reset_state();
    for (int b = 0; b < DRAM_BANKS; b++) awaiting_pre[b] = 1'b1;
    write_pending.delete();
    read_pending.delete();
  endfunction

  always @(posedge clk) begin
    logic bus_busy;
    now = now + 1;
    cycle_count <= cycle_count + 1;
    refresh_window = (longint'(DRAM_BANKS) + longint'(timing.ref_postpone) + 1) * longint'(timing.t_refipb);

    if (bd_clear) begin
      mem.delete();
      stored_poison.delete();
      read_error.delete();
    end else if (bd_op == BD_WRITE) begin
      mem[bd_dsec] = bd_data;
      stored_poison[bd_dsec] = bd_poison;
      read_error[bd_dsec] = '0;
    end else if (bd_op == BD_SET_ERROR) begin
      read_error[bd_dsec] = (read_error.exists(bd_dsec) ? read_error[bd_dsec] : '0) | bd_halves;
    end else if (bd_op == BD_CLEAR_ERROR) begin
      read_error[bd_dsec] = (read_error.exists(bd_dsec) ? read_error[bd_dsec] : '0) & ~bd_halves;
    end
    bd_rdata <= mem.exists(bd_dsec) ? mem[bd_dsec] : '0;
    bd_rpoison <= stored_poison.exists(bd_dsec) ? stored_poison[bd_dsec] : '0;
    bd_rerr <= read_error.exists(bd_dsec) ? read_error[bd_dsec] : '0;

    if (!rst_n) begin
      reset_state();
      dram_rvalid <= 1'b0;
      dram_rdata  <= '0;
      dram_rerr   <= '0;
    end else begin
      bus_busy = dram_rvalid;

      // write data
      if (write_pending.size() != 0 && write_pending[0].due == now) begin
        write_slot_t slot;
        slot = write_pending.pop_front();
        if (!dram_wvalid) begin
          flag(V_WDATA_MISSING, "write data missing");
        end else begin
          bit [DATA_W-1:0] word;
          bit [HALVES-1:0] poison;
          bit [HALVES-1:0] error;
          word = mem.exists(slot.dsec) ? mem[slot.dsec] : '0;
          for (int b = 0; b < STRB_W; b++) begin
            if (dram_wmask[b]) word[8*b+:8] = dram_wdata[8*b+:8];
          end
          mem[slot.dsec] = word;

          // a half written in part keeps the poison and read error of the bytes left in place
          poison = stored_poison.exists(slot.dsec) ? stored_poison[slot.dsec] : '0;
          error = read_error.exists(slot.dsec) ? read_error[slot.dsec] : '0;
          for (int h = 0; h < HALVES; h++) begin
            if (&dram_wmask[h*HALF_BYTES+:HALF_BYTES]) begin
              poison[h] = dram_wpoison[h];
              error[h]  = 1'b0;
            end else if (|dram_wmask[h*HALF_BYTES+:HALF_BYTES]) begin
              poison[h] = poison[h] | dram_wpoison[h];
            end
          end
          stored_poison[slot.dsec] = poison;
          read_error[slot.dsec] = error;
        end
      end else if (dram_wvalid) begin
        flag(V_WDATA_EXTRA, "write data without a write");
      end
      if (dram_wvalid && bus_busy) flag(V_BUS, "read and write data on the bus together");
      if (dram_wvalid || bus_busy) data_cycles <= data_cycles + 1;

      // column before row, so a same-cycle pair to different banks is order free
      if (dram_col_valid) col_command(dram_col_write, dram_col_ap, dram_col_bank, dram_col_addr);
      if (dram_row_valid) row_command(row_cmd_e'(dram_row_cmd), dram_row_bank, dram_row_addr);

      // refresh deadlines
      for (int b = 0; b < DRAM_BANKS; b++) begin
        if (!awaiting_pre[b] && now > deadline[b]) begin
          flag(V_REFRESH, $sformatf("bank %0d missed its refresh", b));
          deadline[b] = now + refresh_window;
        end
      end

      // read data
      if (read_pending.size() != 0 && read_pending[0].due <= now) begin
        read_slot_t slot;
        slot = read_pending.pop_front();
        dram_rvalid <= 1'b1;
        dram_rdata  <= slot.data;
        dram_rerr   <= slot.err;
      end else begin
        dram_rvalid <= 1'b0;
      end
    end
  end

endmodule
