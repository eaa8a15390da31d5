module glg_regs_err
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access, word index within the global window
    input logic [7:2] addr,
    input logic write_en,
    input logic [REG_W-1:0] wdata,
    input logic [REG_STRB_W-1:0] wstrb,
    output logic hit,
    output logic reject,
    output logic [REG_W-1:0] rdata,

    // events
    input event_t [NUM_PORTS-1:0] port_evt,
    input event_t [NUM_PARTS-1:0] part_evt,
    input event_t [NUM_CHANS-1:0] chan_evt,
    input logic   [NUM_PORTS-1:0] rd_over,
    input logic   [NUM_PORTS-1:0] wr_over,

    input  logic ecc_single_mask,
    input  logic other_error,
    output logic irq_error,
    output logic irq_deadline
);

  typedef enum logic [5:0] {
    REG_ERR_STATUS = 6'h10,
    REG_ERR_IRQ_EN = 6'h11,
    REG_ERR_ADDR_LO = 6'h12,
    REG_ERR_ADDR_HI = 6'h13,
    REG_ERR_COUNT_DECERR = 6'h14,
    REG_ERR_COUNT_SLVERR = 6'h15,
    REG_ERR_COUNT_ECC_SINGLE = 6'h16,
    REG_ERR_COUNT_ECC_DOUBLE = 6'h17,
    REG_ERR_COUNT_DRAM_ERR = 6'h18,
    REG_DL_STATUS = 6'h20,
    REG_DL_IRQ_EN = 6'h21,
    REG_QUOTA_STATUS = 6'h22
  } err_reg_e;

  // error classes, in status bit order
  typedef enum int {
    ERR_DECERR = 0,
    ERR_SLVERR = 1,
    ERR_ECC_SINGLE = 2,
    ERR_ECC_DOUBLE = 3,
    ERR_DRAM = 4
  } err_class_e;

  typedef enum int {
    DL_CONFLICT = 0,
    DL_LATE = 1,
    DL_NOGRANT = 2,
    DL_QUOTA = 3
  } dl_class_e;

  localparam int ERR_CLASSES = 5;
  localparam int DL_CLASSES = 4;
  localparam int SOURCES = NUM_PORTS + NUM_PARTS + NUM_CHANS;
  localparam int SOURCE_W = 5;
  localparam int PART_SOURCE_BASE = 16;
  localparam int CHAN_SOURCE_BASE = 24;
  localparam int COUNT_W = 32;
  localparam int INC_W = $clog2(SOURCES * (2 ** ECC_COUNT_W - 1) + 1);
  localparam int QUOTA_WR_SHIFT = 16;
  localparam int SOURCE_SHIFT = 16;

  function automatic logic [COUNT_W-1:0] add_sat(logic [COUNT_W-1:0] count, logic [INC_W-1:0] inc);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(inc);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // sources in priority order: ports, then partitions, then channels
  event_t [SOURCES-1:0] evt;
  logic [SOURCES-1:0][ERR_CLASSES-1:0] evt_err;
  logic [SOURCES-1:0][ERR_CLASSES-1:0][ECC_COUNT_W-1:0] evt_count;
  logic [SOURCES-1:0][SOURCE_W-1:0] evt_source;
  logic [SOURCES-1:0] evt_any;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      if (s < NUM_PORTS) begin
        evt[s] = port_evt[s];
        evt_source[s] = SOURCE_W'(s);
      end else if (s < NUM_PORTS + NUM_PARTS) begin
        evt[s] = part_evt[s-NUM_PORTS];
        evt_source[s] = SOURCE_W'(PART_SOURCE_BASE + s - NUM_PORTS);
      end else begin
        evt[s] = chan_evt[s-NUM_PORTS-NUM_PARTS];
        evt_source[s] = SOURCE_W'(CHAN_SOURCE_BASE + s - NUM_PORTS - NUM_PARTS);
      end
      evt_count[s] = {
        ECC_COUNT_W'(evt[s].dram_err),
        evt[s].ecc_double,
        evt[s].ecc_single,
        ECC_COUNT_W'(evt[s].slverr),
        ECC_COUNT_W'(evt[s].decerr)
      };
      for (int c = 0; c < ERR_CLASSES; c++) evt_err[s][c] = evt_count[s][c] != '0;
      evt_any[s] = |evt_err[s];
    end
  end

  // class summaries and counts per cycle
  logic [ERR_CLASSES-1:0] err_new;
  logic [DL_CLASSES-1:0] dl_new;
  logic [ERR_CLASSES-1:0][INC_W-1:0] err_inc;
  logic [ERR_CLASSES-1:0][INC_W-1:0] err_inc_q;

  always_comb begin
    err_new = '0;
    dl_new  = '0;
    err_inc = '0;
    for (int s = 0; s < SOURCES; s++) begin
      err_new = err_new | evt_err[s];
      dl_new[DL_CONFLICT] = dl_new[DL_CONFLICT] | evt[s].rsv_conflict;
      dl_new[DL_LATE] = dl_new[DL_LATE] | evt[s].rsv_late;
      dl_new[DL_NOGRANT] = dl_new[DL_NOGRANT] | evt[s].rsv_nogrant;
      for (int c = 0; c < ERR_CLASSES; c++) err_inc[c] = err_inc[c] + INC_W'(evt_count[s][c]);
    end
    dl_new[DL_QUOTA] = |{rd_over, wr_over};
  end

  // first error source
  logic [  ADDR_W-1:0] first_addr;
  logic [SOURCE_W-1:0] first_source;

  always_comb begin
    first_addr   = '0;
    first_source = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (evt_any[s]) begin
        first_addr   = evt[s].addr;
        first_source = evt_source[s];
      end
    end
  end

  // registers
  logic [ERR_CLASSES-1:0] err_status;
  logic [ERR_CLASSES-1:0] err_irq_en;
  logic [ADDR_W-1:0] err_addr;
  logic [SOURCE_W-1:0] err_source;
  logic [ERR_CLASSES-1:0][COUNT_W-1:0] err_count;
  logic [DL_CLASSES-1:0] dl_status;
  logic [DL_CLASSES-1:0] dl_irq_en;
  logic [NUM_PORTS-1:0] quota_rd;
  logic [NUM_PORTS-1:0] quota_wr;

  logic [ERR_CLASSES-1:0] err_lanes;
  logic [DL_CLASSES-1:0] dl_lanes;
  logic [ERR_CLASSES-1:0] err_bits;
  logic [DL_CLASSES-1:0] dl_bits;
  logic [NUM_PORTS-1:0] rd_bits;
  logic [NUM_PORTS-1:0] wr_bits;
  logic [ERR_CLASSES-1:0] err_kept;

  // written ones, byte lanes applied
  always_comb begin
    err_lanes = {ERR_CLASSES{wstrb[0]}};
    dl_lanes  = {DL_CLASSES{wstrb[0]}};
    err_bits  = wdata[ERR_CLASSES-1:0] & err_lanes;
    dl_bits   = wdata[DL_CLASSES-1:0] & dl_lanes;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_bits[p] = wdata[p] && wstrb[p/8];
      wr_bits[p] = wdata[QUOTA_WR_SHIFT+p] && wstrb[(QUOTA_WR_SHIFT+p)/8];
    end
  end

  assign err_kept = err_status & ~((write_en && addr == REG_ERR_STATUS) ? err_bits : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status <= '0;
      err_addr   <= '0;
      err_source <= '0;
      dl_status  <= '0;
      quota_rd   <= '0;
      quota_wr   <= '0;
    end else begin
      err_status <= err_kept | err_new;
      if (err_kept == '0 && |evt_any) begin
        err_addr   <= first_addr;
        err_source <= first_source;
      end
      if (write_en && addr == REG_DL_STATUS) dl_status <= (dl_status & ~dl_bits) | dl_new;
      else dl_status <= dl_status | dl_new;
      if (write_en && addr == REG_QUOTA_STATUS) begin
        quota_rd <= (quota_rd & ~rd_bits) | rd_over;
        quota_wr <= (quota_wr & ~wr_bits) | wr_over;
      end else begin
        quota_rd <= quota_rd | rd_over;
        quota_wr <= quota_wr | wr_over;
      end
    end
  end

  // enables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_irq_en <= '0;
      dl_irq_en  <= '0;
    end else if (write_en) begin
      if (addr == REG_ERR_IRQ_EN) err_irq_en <= (err_irq_en & ~err_lanes) | err_bits;
      if (addr == REG_DL_IRQ_EN) dl_irq_en <= (dl_irq_en & ~dl_lanes) | dl_bits;
    end
  end

  // counters take the per-cycle counts one cycle late
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_inc_q <= '0;
      err_count <= '0;
    end else begin
      err_inc_q <= err_inc;
      for (int c = 0; c < ERR_CLASSES; c++) begin
        if (write_en && addr == 6'(REG_ERR_COUNT_DECERR + c))
          err_count[c] <= COUNT_W'(err_inc_q[c]);
        else err_count[c] <= add_sat(err_count[c], err_inc_q[c]);
      end
    end
  end

  // interrupts
  logic [ERR_CLASSES-1:0] err_irq_mask;

  always_comb begin
    err_irq_mask = err_irq_en;
    if (ecc_single_mask) err_irq_mask[ERR_ECC_SINGLE] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_error <= 1'b0;
      irq_deadline <= 1'b0;
    end else begin
      irq_error <= |(err_status & err_irq_mask) || other_error;
      irq_deadline <= |(dl_status & dl_irq_en);
    end
  end

  assign reject = addr == REG_ERR_ADDR_LO || addr == REG_ERR_ADDR_HI;

  // read mux
  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    unique case (addr)
      REG_ERR_STATUS: rdata[ERR_CLASSES-1:0] = err_status;
      REG_ERR_IRQ_EN: rdata[ERR_CLASSES-1:0] = err_irq_en;
      REG_ERR_ADDR_LO: rdata = err_addr[31:0];
      REG_ERR_ADDR_HI: begin
        rdata[ADDR_W-33:0] = err_addr[ADDR_W-1:32];
        rdata[SOURCE_SHIFT+:SOURCE_W] = err_source;
      end
      REG_ERR_COUNT_DECERR: rdata = err_count[ERR_DECERR];
      REG_ERR_COUNT_SLVERR: rdata = err_count[ERR_SLVERR];
      REG_ERR_COUNT_ECC_SINGLE: rdata = err_count[ERR_ECC_SINGLE];
      REG_ERR_COUNT_ECC_DOUBLE: rdata = err_count[ERR_ECC_DOUBLE];
      REG_ERR_COUNT_DRAM_ERR: rdata = err_count[ERR_DRAM];
      REG_DL_STATUS: rdata[DL_CLASSES-1:0] = dl_status;
      REG_DL_IRQ_EN: rdata[DL_CLASSES-1:0] = dl_irq_en;
      REG_QUOTA_STATUS: begin
        rdata[NUM_PORTS-1:0] = quota_rd;
        rdata[QUOTA_WR_SHIFT+:NUM_PORTS] = quota_wr;
      end
      default: hit = 1'b0;
    endcase
  end

endmodule
