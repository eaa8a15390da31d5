// named per-port axi signals for cocotbext-axi
`define GLG_TB_AXI_PORTS(p) \
    input  logic                        s``p``_axi_awvalid, \
    output logic                        s``p``_axi_awready, \
    input  logic [glg_pkg::ID_W-1:0]    s``p``_axi_awid, \
    input  logic [glg_pkg::ADDR_W-1:0]  s``p``_axi_awaddr, \
    input  logic [7:0]                  s``p``_axi_awlen, \
    input  logic [2:0]                  s``p``_axi_awsize, \
    input  logic [1:0]                  s``p``_axi_awburst, \
    input  logic [3:0]                  s``p``_axi_awcache, \
    input  logic [glg_pkg::AWUSER_W-1:0] s``p``_axi_awuser, \
    input  logic                        s``p``_axi_wvalid, \
    output logic                        s``p``_axi_wready, \
    input  logic [glg_pkg::DATA_W-1:0]  s``p``_axi_wdata, \
    input  logic [glg_pkg::STRB_W-1:0]  s``p``_axi_wstrb, \
    input  logic                        s``p``_axi_wlast, \
    output logic                        s``p``_axi_bvalid, \
    input  logic                        s``p``_axi_bready, \
    output logic [glg_pkg::ID_W-1:0]    s``p``_axi_bid, \
    output logic [1:0]                  s``p``_axi_bresp, \
    output logic [glg_pkg::BUSER_W-1:0] s``p``_axi_buser, \
    input  logic                        s``p``_axi_arvalid, \
    output logic                        s``p``_axi_arready, \
    input  logic [glg_pkg::ID_W-1:0]    s``p``_axi_arid, \
    input  logic [glg_pkg::ADDR_W-1:0]  s``p``_axi_araddr, \
    input  logic [7:0]                  s``p``_axi_arlen, \
    input  logic [2:0]                  s``p``_axi_arsize, \
    input  logic [1:0]                  s``p``_axi_arburst, \
    input  logic [3:0]                  s``p``_axi_arcache, \
    output logic                        s``p``_axi_rvalid, \
    input  logic                        s``p``_axi_rready, \
    output logic [glg_pkg::ID_W-1:0]    s``p``_axi_rid, \
    output logic [glg_pkg::DATA_W-1:0]  s``p``_axi_rdata, \
    output logic [1:0]                  s``p``_axi_rresp, \
    output logic                        s``p``_axi_rlast, \
    output logic [glg_pkg::RUSER_W-1:0] s``p``_axi_ruser,

`define GLG_TB_AXI_WIRES(p) \
    assign axi_awvalid[p] = s``p``_axi_awvalid; \
    assign s``p``_axi_awready = axi_awready[p]; \
    assign axi_awid[p] = s``p``_axi_awid; \
    assign axi_awaddr[p] = s``p``_axi_awaddr; \
    assign axi_awlen[p] = s``p``_axi_awlen; \
    assign axi_awsize[p] = s``p``_axi_awsize; \
    assign axi_awburst[p] = s``p``_axi_awburst; \
    assign axi_awcache[p] = s``p``_axi_awcache; \
    assign axi_awuser[p] = s``p``_axi_awuser; \
    assign axi_wvalid[p] = s``p``_axi_wvalid; \
    assign s``p``_axi_wready = axi_wready[p]; \
    assign axi_wdata[p] = s``p``_axi_wdata; \
    assign axi_wstrb[p] = s``p``_axi_wstrb; \
    assign axi_wlast[p] = s``p``_axi_wlast; \
    assign s``p``_axi_bvalid = axi_bvalid[p]; \
    assign axi_bready[p] = s``p``_axi_bready; \
    assign s``p``_axi_bid = axi_bid[p]; \
    assign s``p``_axi_bresp = axi_bresp[p]; \
    assign s``p``_axi_buser = axi_buser[p]; \
    assign axi_arvalid[p] = s``p``_axi_arvalid; \
    assign s``p``_axi_arready = axi_arready[p]; \
    assign axi_arid[p] = s``p``_axi_arid; \
    assign axi_araddr[p] = s``p``_axi_araddr; \
    assign axi_arlen[p] = s``p``_axi_arlen; \
    assign axi_arsize[p] = s``p``_axi_arsize; \
    assign axi_arburst[p] = s``p``_axi_arburst; \
    assign axi_arcache[p] = s``p``_axi_arcache; \
    assign s``p``_axi_rvalid = axi_rvalid[p]; \
    assign axi_rready[p] = s``p``_axi_rready; \
    assign s``p``_axi_rid = axi_rid[p]; \
    assign s``p``_axi_rdata = axi_rdata[p]; \
    assign s``p``_axi_rresp = axi_rresp[p]; \
    assign s``p``_axi_rlast = axi_rlast[p]; \
    assign s``p``_axi_ruser = axi_ruser[p];

module tb_glg
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    `GLG_TB_AXI_PORTS(0)
    `GLG_TB_AXI_PORTS(1)
    `GLG_TB_AXI_PORTS(2)
    `GLG_TB_AXI_PORTS(3)
`ifndef GLG_REDUCED
    `GLG_TB_AXI_PORTS(4)
    `GLG_TB_AXI_PORTS(5)
    `GLG_TB_AXI_PORTS(6)
    `GLG_TB_AXI_PORTS(7)
    `GLG_TB_AXI_PORTS(8)
    `GLG_TB_AXI_PORTS(9)
    `GLG_TB_AXI_PORTS(10)
    `GLG_TB_AXI_PORTS(11)
`endif

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    input logic chirp_start,
    input logic frame_start,
    input logic [63:0] time_now,

    output logic irq_error,
    output logic irq_deadline,
    output logic safety_alarm,

    // dram device model backdoor and status, index c for channel c
    input logic [NUM_CHANS-1:0][1:0] dram_bd_op,
    input logic [NUM_CHANS-1:0][DSEC_W-1:0] dram_bd_dsec,
    input logic [NUM_CHANS-1:0][DATA_W-1:0] dram_bd_data,
    input logic [NUM_CHANS-1:0][HALVES-1:0] dram_bd_poison,
    input logic [NUM_CHANS-1:0][HALVES-1:0] dram_bd_halves,
    input logic [NUM_CHANS-1:0] dram_bd_clear,
    output logic [NUM_CHANS-1:0][DATA_W-1:0] dram_bd_rdata,
    output logic [NUM_CHANS-1:0][HALVES-1:0] dram_bd_rpoison,
    output logic [NUM_CHANS-1:0][HALVES-1:0] dram_bd_rerr,
    output logic [NUM_CHANS-1:0][31:0] dram_violations,
    output logic [NUM_CHANS-1:0][63:0] dram_data_cycles,
    output logic [63:0] cycle_count
);

  logic [NUM_PORTS-1:0] axi_awvalid;
  logic [NUM_PORTS-1:0] axi_awready;
  logic [NUM_PORTS-1:0][ID_W-1:0] axi_awid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] axi_awaddr;
  logic [NUM_PORTS-1:0][7:0] axi_awlen;
  logic [NUM_PORTS-1:0][2:0] axi_awsize;
  logic [NUM_PORTS-1:0][1:0] axi_awburst;
  logic [NUM_PORTS-1:0][3:0] axi_awcache;
  logic [NUM_PORTS-1:0][AWUSER_W-1:0] axi_awuser;
  logic [NUM_PORTS-1:0] axi_wvalid;
  logic [NUM_PORTS-1:0] axi_wready;
  logic [NUM_PORTS-1:0][DATA_W-1:0] axi_wdata;
  logic [NUM_PORTS-1:0][STRB_W-1:0] axi_wstrb;
  logic [NUM_PORTS-1:0] axi_wlast;
  logic [NUM_PORTS-1:0] axi_bvalid;
  logic [NUM_PORTS-1:0] axi_bready;
  logic [NUM_PORTS-1:0][ID_W-1:0] axi_bid;
  logic [NUM_PORTS-1:0][1:0] axi_bresp;
  logic [NUM_PORTS-1:0][BUSER_W-1:0] axi_buser;
  logic [NUM_PORTS-1:0] axi_arvalid;
  logic [NUM_PORTS-1:0] axi_arready;
  logic [NUM_PORTS-1:0][ID_W-1:0] axi_arid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] axi_araddr;
  logic [NUM_PORTS-1:0][7:0] axi_arlen;
  logic [NUM_PORTS-1:0][2:0] axi_arsize;
  logic [NUM_PORTS-1:0][1:0] axi_arburst;
  logic [NUM_PORTS-1:0][3:0] axi_arcache;
  logic [NUM_PORTS-1:0] axi_rvalid;
  logic [NUM_PORTS-1:0] axi_rready;
  logic [NUM_PORTS-1:0][ID_W-1:0] axi_rid;
  logic [NUM_PORTS-1:0][DATA_W-1:0] axi_rdata;
  logic [NUM_PORTS-1:0][1:0] axi_rresp;
  logic [NUM_PORTS-1:0] axi_rlast;
  logic [NUM_PORTS-1:0][RUSER_W-1:0] axi_ruser;

  `GLG_TB_AXI_WIRES(0)
  `GLG_TB_AXI_WIRES(1)
  `GLG_TB_AXI_WIRES(2)
  `GLG_TB_AXI_WIRES(3)
`ifndef GLG_REDUCED
  `GLG_TB_AXI_WIRES(4)
  `GLG_TB_AXI_WIRES(5)
  `GLG_TB_AXI_WIRES(6)
  `GLG_TB_AXI_WIRES(7)
  `GLG_TB_AXI_WIRES(8)
  `GLG_TB_AXI_WIRES(9)
  `GLG_TB_AXI_WIRES(10)
  `GLG_TB_AXI_WIRES(11)
`endif

  // dram pins
  logic [NUM_CHANS-1:0] dram_row_valid;
  logic [NUM_CHANS-1:0][1:0] dram_row_cmd;
  logic [NUM_CHANS-1:0][DRAM_BANK_W-1:0] dram_row_bank;
  logic [NUM_CHANS-1:0][DRAM_ROW_W-1:0] dram_row_addr;
  logic [NUM_CHANS-1:0] dram_col_valid;
  logic [NUM_CHANS-1:0] dram_col_write;
  logic [NUM_CHANS-1:0] dram_col_ap;
  logic [NUM_CHANS-1:0][DRAM_BANK_W-1:0] dram_col_bank;
  logic [NUM_CHANS-1:0][DRAM_COL_W-1:0] dram_col_addr;
  logic [NUM_CHANS-1:0] dram_wvalid;
  logic [NUM_CHANS-1:0][DATA_W-1:0] dram_wdata;
  logic [NUM_CHANS-1:0][STRB_W-1:0] dram_wmask;
  logic [NUM_CHANS-1:0][HALVES-1:0] dram_wpoison;
  logic [NUM_CHANS-1:0] dram_rvalid;
  logic [NUM_CHANS-1:0][DATA_W-1:0] dram_rdata;
  logic [NUM_CHANS-1:0][HALVES-1:0] dram_rerr;

  glg_mss u_mss (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awvalid(axi_awvalid),
      .s_axi_awready(axi_awready),
      .s_axi_awid(axi_awid),
      .s_axi_awaddr(axi_awaddr),
      .s_axi_awlen(axi_awlen),
      .s_axi_awsize(axi_awsize),
      .s_axi_awburst(axi_awburst),
      .s_axi_awcache(axi_awcache),
      .s_axi_awuser(axi_awuser),
      .s_axi_wvalid(axi_wvalid),
      .s_axi_wready(axi_wready),
      .s_axi_wdata(axi_wdata),
      .s_axi_wstrb(axi_wstrb),
      .s_axi_wlast(axi_wlast),
      .s_axi_bvalid(axi_bvalid),
      .s_axi_bready(axi_bready),
      .s_axi_bid(axi_bid),
      .s_axi_bresp(axi_bresp),
      .s_axi_buser(axi_buser),
      .s_axi_arvalid(axi_arvalid),
      .s_axi_arready(axi_arready),
      .s_axi_arid(axi_arid),
      .s_axi_araddr(axi_araddr),
      .s_axi_arlen(axi_arlen),
      .s_axi_arsize(axi_arsize),
      .s_axi_arburst(axi_arburst),
      .s_axi_arcache(axi_arcache),
      .s_axi_rvalid(axi_rvalid),
      .s_axi_rready(axi_rready),
      .s_axi_rid(axi_rid),
      .s_axi_rdata(axi_rdata),
      .s_axi_rresp(axi_rresp),
      .s_axi_rlast(axi_rlast),
      .s_axi_ruser(axi_ruser),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .chirp_start(chirp_start),
      .frame_start(frame_start),
      .time_now(time_now),
      .dram_row_valid(dram_row_valid),
      .dram_row_cmd(dram_row_cmd),
      .dram_row_bank(dram_row_bank),
      .dram_row_addr(dram_row_addr),
      .dram_col_valid(dram_col_valid),
      .dram_col_write(dram_col_write),
      .dram_col_ap(dram_col_ap),
      .dram_col_bank(dram_col_bank),
      .dram_col_addr(dram_col_addr),
      .dram_wvalid(dram_wvalid),
      .dram_wdata(dram_wdata),
      .dram_wmask(dram_wmask),
      .dram_wpoison(dram_wpoison),
      .dram_rvalid(dram_rvalid),
      .dram_rdata(dram_rdata),
      .dram_rerr(dram_rerr),
      .irq_error(irq_error),
      .irq_deadline(irq_deadline),
      .safety_alarm(safety_alarm)
  );

  // No safety alarm without an injected fault (plusarg glg_faults) or a self-test. Every alarm
  // enable is set from reset, so any SAFETY_STATUS bit, and with it the safety cause of irq_error,
  // raises it. The register checker marks the status bits that no self-test explains.
  logic faults_injected;
  logic self_test_status;

  initial faults_injected = $test$plusargs("glg_faults");

`ifdef GLG_NETLIST
  // the netlist keeps no register checker, and no netlist test runs a self-test
  assign self_test_status = 1'b0;
`else
  assign self_test_status = u_mss.u_regs.safety_status != '0
      && (u_mss.u_regs.safety_status & u_mss.u_regs.u_regs_chk.unexplained) == '0;
`endif

  a_no_safety_alarm :
  assert property (@(posedge clk) disable iff (!rst_n || faults_injected) safety_alarm |-> $past(
      self_test_status
  ))
  else $error("safety_alarm high without an injected fault or a self-test");

  // A run from a random state (plusarg glg_random_state) holds every assertion and the DRAM
  // device models off until the cycle after its first reset, because before it the flops and
  // the values the assertions sample are random, and Verilator may evaluate them once at time 0.
  logic held_for_reset;
  logic reset_seen;
  logic dram_rst_n;

  initial begin
    held_for_reset = $test$plusargs("glg_random_state");
    reset_seen = 1'b0;
    if (held_for_reset) $assertoff;
  end

  always @(posedge clk)
    if (held_for_reset) begin
      if (!rst_n) reset_seen <= 1'b1;
      else if (reset_seen) begin
        held_for_reset <= 1'b0;
        $asserton;
      end
    end

  assign dram_rst_n = rst_n && !held_for_reset;

  // timing set a, the reset value of the channel timing registers; a test that
  // reprograms a channel must write the same values here
  dram_timing_t dram_timing[NUM_CHANS];

  initial begin
    for (int c = 0; c < NUM_CHANS; c++) begin
      dram_timing[c] = '{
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
    end
  end

`ifdef GLG_TB_NO_DRAM
  assign dram_rvalid = '0;
  assign dram_rdata = '0;
  assign dram_rerr = '0;
  assign dram_bd_rdata = '0;
  assign dram_bd_rpoison = '0;
  assign dram_bd_rerr = '0;
  assign dram_violations = '0;
  assign dram_data_cycles = '0;
  assign cycle_count = '0;
`else
  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_dram
    logic [63:0] channel_cycles;
    logic [ 7:0] first_violation;

    glg_dram_model u_dram (
        .clk(clk),
        .rst_n(dram_rst_n),
        .timing(dram_timing[c]),
        .dram_row_valid(dram_row_valid[c]),
        .dram_row_cmd(dram_row_cmd[c]),
        .dram_row_bank(dram_row_bank[c]),
        .dram_row_addr(dram_row_addr[c]),
        .dram_col_valid(dram_col_valid[c]),
        .dram_col_write(dram_col_write[c]),
        .dram_col_ap(dram_col_ap[c]),
        .dram_col_bank(dram_col_bank[c]),
        .dram_col_addr(dram_col_addr[c]),
        .dram_wvalid(dram_wvalid[c]),
        .dram_wdata(dram_wdata[c]),
        .dram_wmask(dram_wmask[c]),
        .dram_wpoison(dram_wpoison[c]),
        .dram_rvalid(dram_rvalid[c]),
        .dram_rdata(dram_rdata[c]),
        .dram_rerr(dram_rerr[c]),
        .bd_op(dram_bd_op[c]),
        .bd_dsec(dram_bd_dsec[c]),
        .bd_data(dram_bd_data[c]),
        .bd_poison(dram_bd_poison[c]),
        .bd_halves(dram_bd_halves[c]),
        .bd_clear(dram_bd_clear[c]),
        .bd_rdata(dram_bd_rdata[c]),
        .bd_rpoison(dram_bd_rpoison[c]),
        .bd_rerr(dram_bd_rerr[c]),
        .violations(dram_violations[c]),
        .first_violation(first_violation),
        .data_cycles(dram_data_cycles[c]),
        .cycle_count(channel_cycles)
    );
  end
  assign cycle_count = g_dram[0].channel_cycles;
`endif

endmodule
