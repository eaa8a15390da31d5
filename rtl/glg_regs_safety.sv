module glg_regs_safety
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access, word index within the global window
    input logic [7:2] addr,
    input logic write_en,
    input logic read_en,
    input logic [REG_W-1:0] wdata,
    input logic [REG_STRB_W-1:0] wstrb,
    output logic hit,
    output logic reject,
    output logic [REG_W-1:0] rdata,

    // group reports, and the time of the cycle before them
    input logic [NUM_PARTS-1:0][SAFE_PART_GROUPS-1:0] part_safety,
    input logic [SAFE_XBAR_GROUPS-1:0] xbar_safety,
    input logic [TIME_W-1:0] time_now,

    output logic [REG_W-1:0] status_word,
    output logic irq,
    output logic alarm,
    output safe_test_t test
);

  typedef enum logic [5:0] {
    REG_SAFETY_STATUS = 6'h28,
    REG_SAFETY_IRQ_EN = 6'h29,
    REG_SAFETY_ALARM_EN = 6'h2a,
    REG_SAFETY_FIRST = 6'h2b,
    REG_SAFETY_TIME_LO = 6'h2c,
    REG_SAFETY_TIME_HI = 6'h2d,
    REG_SAFETY_TEST = 6'h2e
  } safety_reg_e;

  // status bit 4k + g for partition k and group g, crossbar groups from bit 16
  localparam int XBAR_SHIFT = 16;
  localparam int STATUS_W = XBAR_SHIFT + SAFE_XBAR_GROUPS;
  localparam int PART_BITS = NUM_PARTS * SAFE_PART_GROUPS;
  localparam int FIRST_PART_SHIFT = 8;
  localparam int FIRST_VALID_BIT = 31;
  localparam int TEST_GROUP_SHIFT = 4;
  localparam int TEST_PART_SHIFT = 8;
  localparam int TEST_QUAD_SHIFT = 12;
  localparam int TEST_INDEX_SHIFT = 16;

  function automatic logic [STATUS_W-1:0] implemented_bits();
    logic [STATUS_W-1:0] bits;
    bits = '0;
    bits[PART_BITS-1:0] = '1;
    bits[XBAR_SHIFT+:SAFE_XBAR_GROUPS] = '1;
    return bits;
  endfunction

  localparam logic [STATUS_W-1:0] IMPLEMENTED = implemented_bits();

  // reports in status bit order
  logic [STATUS_W-1:0] report;

  always_comb begin
    report = '0;
    report[PART_BITS-1:0] = part_safety;
    report[XBAR_SHIFT+:SAFE_XBAR_GROUPS] = xbar_safety;
  end

  // lowest reporting bit, as group and partition
  logic [SAFE_GROUP_W-1:0] report_group;
  logic [PART_W-1:0] report_part;

  always_comb begin
    report_group = '0;
    report_part  = '0;
    for (int b = STATUS_W - 1; b >= 0; b--) begin
      if (report[b]) begin
        if (b < XBAR_SHIFT) begin
          report_group = SAFE_GROUP_W'(b % SAFE_PART_GROUPS);
          report_part  = PART_W'(b / SAFE_PART_GROUPS);
        end else begin
          report_group = SAFE_GROUP_W'(int'(SAFE_XREQ) + b - XBAR_SHIFT);
          report_part  = '0;
        end
      end
    end
  end

  // written ones, byte lanes applied
  logic [STATUS_W-1:0] status;
  logic [STATUS_W-1:0] lanes;
  logic [STATUS_W-1:0] written;
  logic [STATUS_W-1:0] cleared;
  logic [STATUS_W-1:0] kept;

  always_comb begin
    for (int b = 0; b < STATUS_W; b++) lanes[b] = wstrb[b/8] && IMPLEMENTED[b];
  end

  assign written = wdata[STATUS_W-1:0] & lanes;
  assign cleared = (write_en && addr == REG_SAFETY_STATUS) ? written : '0;
  assign kept = status & ~cleared;

  // status and the first-error record
  logic first_valid;
  logic [SAFE_GROUP_W-1:0] first_group;
  logic [PART_W-1:0] first_part;
  logic [TIME_W-1:0] first_time;
  logic [REG_W-1:0] time_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
      first_valid <= 1'b0;
      first_group <= '0;
      first_part <= '0;
      first_time <= '0;
    end else begin
      status <= kept | report;
      if (kept == '0 && report != '0) begin
        first_valid <= 1'b1;
        first_group <= report_group;
        first_part  <= report_part;
        first_time  <= time_now;
      end
    end
  end

  // reading the low time word latches the high one
  always_ff @(posedge clk) begin
    if (!rst_n) time_hold <= '0;
    else if (read_en && addr == REG_SAFETY_TIME_LO) time_hold <= first_time[TIME_W-1:REG_W];
  end

  // enables
  logic [STATUS_W-1:0] irq_en;
  logic [STATUS_W-1:0] alarm_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_en   <= '0;
      alarm_en <= IMPLEMENTED;
    end else if (write_en) begin
      if (addr == REG_SAFETY_IRQ_EN) irq_en <= (irq_en & ~lanes) | written;
      if (addr == REG_SAFETY_ALARM_EN) alarm_en <= (alarm_en & ~lanes) | written;
    end
  end

  assign status_word = REG_W'(status);
  assign irq = |(status & irq_en);

  always_ff @(posedge clk) begin
    if (!rst_n) alarm <= 1'b0;
    else alarm <= |(status & alarm_en);
  end

  // self-test request, one cycle per write
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REG_W-1:0] test_word;  // reserved bits ignored
  /* verilator lint_on UNUSEDSIGNAL */

  assign test_word = strobe_merge('0, wdata, wstrb);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test <= '0;
    end else if (write_en && addr == REG_SAFETY_TEST) begin
      test.valid <= 1'b1;
      test.mode  <= safe_test_e'(test_word[1:0]);
      test.group <= safe_group_e'(test_word[TEST_GROUP_SHIFT+:SAFE_GROUP_W]);
      test.part  <= test_word[TEST_PART_SHIFT+:PART_W];
      test.quad  <= test_word[TEST_QUAD_SHIFT+:QUAD_W];
      test.index <= test_word[TEST_INDEX_SHIFT+:SAFE_INDEX_W];
    end else begin
      test <= '0;
    end
  end

  assign reject = addr inside {REG_SAFETY_FIRST, REG_SAFETY_TIME_LO, REG_SAFETY_TIME_HI};

  // read mux
  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    unique case (addr)
      REG_SAFETY_STATUS: rdata[STATUS_W-1:0] = status;
      REG_SAFETY_IRQ_EN: rdata[STATUS_W-1:0] = irq_en;
      REG_SAFETY_ALARM_EN: rdata[STATUS_W-1:0] = alarm_en;
      REG_SAFETY_FIRST: begin
        rdata[SAFE_GROUP_W-1:0] = first_group;
        rdata[FIRST_PART_SHIFT+:PART_W] = first_part;
        rdata[FIRST_VALID_BIT] = first_valid;
      end
      REG_SAFETY_TIME_LO: rdata = first_time[REG_W-1:0];
      REG_SAFETY_TIME_HI: rdata = time_hold;
      REG_SAFETY_TEST: rdata = '0;
      default: hit = 1'b0;
    endcase
  end

endmodule
