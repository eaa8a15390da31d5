`timescale 1ns / 1ps

module tb_gate_reset;
  import glg_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;

  logic clk;
  logic rst_n;

  // inputs held idle
  logic [NUM_PORTS-1:0] s_axi_awvalid;
  logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_awid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] s_axi_awaddr;
  logic [NUM_PORTS-1:0][7:0] s_axi_awlen;
  logic [NUM_PORTS-1:0][2:0] s_axi_awsize;
  logic [NUM_PORTS-1:0][1:0] s_axi_awburst;
  logic [NUM_PORTS-1:0][3:0] s_axi_awcache;
  logic [NUM_PORTS-1:0][AWUSER_W-1:0] s_axi_awuser;
  logic [NUM_PORTS-1:0] s_axi_wvalid;
  logic [NUM_PORTS-1:0][DATA_W-1:0] s_axi_wdata;
  logic [NUM_PORTS-1:0][STRB_W-1:0] s_axi_wstrb;
  logic [NUM_PORTS-1:0] s_axi_wlast;
  logic [NUM_PORTS-1:0] s_axi_bready;
  logic [NUM_PORTS-1:0] s_axi_arvalid;
  logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_arid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] s_axi_araddr;
  logic [NUM_PORTS-1:0][7:0] s_axi_arlen;
  logic [NUM_PORTS-1:0][2:0] s_axi_arsize;
  logic [NUM_PORTS-1:0][1:0] s_axi_arburst;
  logic [NUM_PORTS-1:0][3:0] s_axi_arcache;
  logic [NUM_PORTS-1:0] s_axi_rready;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic chirp_start;
  logic frame_start;
  logic [63:0] time_now;
  logic [NUM_CHANS-1:0] dram_rvalid;
  logic [NUM_CHANS-1:0][DATA_W-1:0] dram_rdata;
  logic [NUM_CHANS-1:0][HALVES-1:0] dram_rerr;

  // control outputs
  logic [NUM_PORTS-1:0] s_axi_awready;
  logic [NUM_PORTS-1:0] s_axi_wready;
  logic [NUM_PORTS-1:0] s_axi_bvalid;
  logic [NUM_PORTS-1:0] s_axi_arready;
  logic [NUM_PORTS-1:0] s_axi_rvalid;
  logic pready;
  logic pslverr;
  logic irq_error;
  logic irq_deadline;
  logic safety_alarm;

  // dram interface, every bit checked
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

  // data outputs, unchecked
  logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_bid;
  logic [NUM_PORTS-1:0][1:0] s_axi_bresp;
  logic [NUM_PORTS-1:0][BUSER_W-1:0] s_axi_buser;
  logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_rid;
  logic [NUM_PORTS-1:0][DATA_W-1:0] s_axi_rdata;
  logic [NUM_PORTS-1:0][1:0] s_axi_rresp;
  logic [NUM_PORTS-1:0] s_axi_rlast;
  logic [NUM_PORTS-1:0][RUSER_W-1:0] s_axi_ruser;
  logic [31:0] prdata;

  glg_mss u_mss (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_buser(s_axi_buser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_ruser(s_axi_ruser),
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

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // idle bus, data inputs left at x
  initial begin
    rst_n = 1'b0;
    s_axi_awvalid = '0;
    s_axi_wvalid = '0;
    s_axi_bready = '1;
    s_axi_arvalid = '0;
    s_axi_rready = '1;
    psel = 1'b0;
    penable = 1'b0;
    chirp_start = 1'b0;
    frame_start = 1'b0;
    time_now = '0;
    dram_rvalid = '0;
  end

  int errors;
  int cycle;

  // Icarus 13 gives $isunknown of a concatenation as 1 even when every bit is
  // known, so an x or z bit is found by the reduction xor instead
  task automatic check_known(input string when);
    if ((^{s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid}) === 1'bx) begin
      $display("%s: axi handshake x (aw %b w %b b %b ar %b r %b)", when, s_axi_awready,
               s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid);
      errors++;
    end
    if ((^{pready, pslverr, irq_error, irq_deadline, safety_alarm}) === 1'bx) begin
      $display("%s: register or interrupt x (pready %b pslverr %b irq %b %b alarm %b)", when,
               pready, pslverr, irq_error, irq_deadline, safety_alarm);
      errors++;
    end
    if ((^{dram_row_valid, dram_col_valid, dram_wvalid}) === 1'bx) begin
      $display("%s: dram command x (row %b col %b wdata %b)", when, dram_row_valid, dram_col_valid,
               dram_wvalid);
      errors++;
    end
    for (int chan = 0; chan < NUM_CHANS; chan++) begin
      if ((^{dram_row_cmd[chan], dram_row_bank[chan], dram_row_addr[chan]}) === 1'bx) begin
        $display("%s: dram %0d row fields x (cmd %b bank %b addr %b)", when, chan,
                 dram_row_cmd[chan], dram_row_bank[chan], dram_row_addr[chan]);
        errors++;
      end
      if ((^{dram_col_write[chan], dram_col_ap[chan], dram_col_bank[chan], dram_col_addr[chan]}) === 1'bx) begin
        $display("%s: dram %0d column fields x (write %b ap %b bank %b addr %b)", when, chan,
                 dram_col_write[chan], dram_col_ap[chan], dram_col_bank[chan], dram_col_addr[chan]);
        errors++;
      end
      if ((^{dram_wdata[chan], dram_wmask[chan], dram_wpoison[chan]}) === 1'bx) begin
        $display("%s: dram %0d write data x (mask %h poison %b data %h)", when, chan,
                 dram_wmask[chan], dram_wpoison[chan], dram_wdata[chan]);
        errors++;
      end
    end
  endtask

  initial begin
    errors = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_known("last reset cycle");
    rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
    end
    if (errors != 0) begin
      $display("FAIL: %0d unknown output groups over the checked cycles", errors);
      $fatal(1);
    end
    $display("PASS: every checked output known from the last reset cycle through %0d cycles",
             CHECK_CYCLES);
    $finish;
  end

endmodule
