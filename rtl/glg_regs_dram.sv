module glg_regs_dram
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access, word index within the channel window
    input logic [4:2] addr,
    input logic write_en,
    input logic [REG_W-1:0] wdata,
    input logic [REG_STRB_W-1:0] wstrb,
    output logic hit,
    output logic reject,
    output logic [REG_W-1:0] rdata,

    output logic enable,
    output dram_timing_t timing
);

  typedef enum logic [2:0] {
    REG_CTRL = 3'd0,
    REG_TIMING0 = 3'd1,
    REG_TIMING1 = 3'd2,
    REG_TIMING2 = 3'd3,
    REG_TIMING3 = 3'd4,
    REG_TIMING4 = 3'd5,
    REG_TIMING5 = 3'd6
  } dram_reg_e;

  localparam int NUM_REGS = 7;

  localparam dram_timing_t TIMING_RESET = '{
      t_rcd: 8'd8,
      t_rp: 8'd8,
      t_ras: 8'd17,
      t_rc: 8'd25,
      t_rrd_s: 8'd2,
      t_rrd_l: 8'd2,
      t_faw: 8'd8,
      t_ccd_s: 8'd1,
      t_ccd_l: 8'd2,
      t_wtr_s: 8'd2,
      t_wtr_l: 8'd6,
      t_rtw: 8'd7,
      t_wr: 8'd14,
      t_rtp: 8'd3,
      rl: 8'd9,
      wl: 8'd5,
      t_rfcpb: 10'd56,
      t_refipb: 16'd97,
      ref_postpone: 4'd8,
      age_cap: 8'd160,
      wr_high: 6'd24,
      wr_low: 6'd8
  };

  function automatic logic [REG_W-1:0] pack(dram_timing_t t, logic en, logic [2:0] index);
    logic [REG_W-1:0] word;
    word = '0;
    unique case (index)
      REG_CTRL: word[0] = en;
      REG_TIMING0: word = {t.t_rc, t.t_ras, t.t_rp, t.t_rcd};
      REG_TIMING1: word = {t.t_ccd_s, t.t_faw, t.t_rrd_l, t.t_rrd_s};
      REG_TIMING2: word = {t.t_rtw, t.t_wtr_l, t.t_wtr_s, t.t_ccd_l};
      REG_TIMING3: word = {t.wl, t.rl, t.t_rtp, t.t_wr};
      REG_TIMING4: begin
        word[9:0]   = t.t_rfcpb;
        word[19:16] = t.ref_postpone;
        word[31:24] = t.age_cap;
      end
      REG_TIMING5: begin
        word[15:0]  = t.t_refipb;
        word[21:16] = t.wr_high;
        word[29:24] = t.wr_low;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic dram_timing_t unpack(dram_timing_t t, logic [2:0] index,
                                          logic [REG_W-1:0] word);
    dram_timing_t next;
    next = t;
    unique case (index)
      REG_TIMING0: {next.t_rc, next.t_ras, next.t_rp, next.t_rcd} = word;
      REG_TIMING1: {next.t_ccd_s, next.t_faw, next.t_rrd_l, next.t_rrd_s} = word;
      REG_TIMING2: {next.t_rtw, next.t_wtr_l, next.t_wtr_s, next.t_ccd_l} = word;
      REG_TIMING3: {next.wl, next.rl, next.t_rtp, next.t_wr} = word;
      REG_TIMING4: begin
        next.t_rfcpb = word[9:0];
        next.ref_postpone = word[19:16];
        next.age_cap = word[31:24];
      end
      REG_TIMING5: begin
        next.t_refipb = word[15:0];
        next.wr_high  = word[21:16];
        next.wr_low   = word[29:24];
      end
      default: next = t;
    endcase
    return next;
  endfunction

  logic [REG_W-1:0] merged;

  assign rdata = pack(timing, enable, addr);
  assign merged = strobe_merge(rdata, wdata, wstrb);
  assign hit = addr < 3'(NUM_REGS);

  // the timing set is frozen while the channel runs
  assign reject = addr != REG_CTRL && enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b1;
      timing <= TIMING_RESET;
    end else if (write_en) begin
      if (addr == REG_CTRL) enable <= merged[0];
      else timing <= unpack(timing, addr, merged);
    end
  end

endmodule
