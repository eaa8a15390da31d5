module glg_regs
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apb4
    input logic psel,
    input logic penable,
    input logic pwrite,
    // the byte offset within a word is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [APB_ADDR_W-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [REG_W-1:0] pwdata,
    input logic [REG_STRB_W-1:0] pstrb,
    output logic [REG_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    // timing engine, registered once at the top
    input logic chirp_start,
    input logic frame_start,
    input logic [TIME_W-1:0] time_now,

    // modes
    glg_cfg_if.regs cfg,

    // status and events
    input logic init_done,
    input logic [NUM_PARTS-1:0] full_table,
    input logic [NUM_PARTS-1:0] handover_busy,
    input logic [NUM_PARTS-1:0] handover_done,
    input event_t [NUM_PORTS-1:0] port_evt,
    input event_t [NUM_PARTS-1:0] part_evt,
    input event_t [NUM_CHANS-1:0] chan_evt,
    input logic [NUM_PORTS-1:0][BEAT_BYTES_W-1:0] rd_bytes,
    input logic [NUM_PORTS-1:0][BEAT_BYTES_W-1:0] wr_bytes,

    output logic irq_error,
    output logic irq_deadline,

    // lockstep, parity and ownership reports, and the self-test
    input logic [NUM_PARTS-1:0][SAFE_PART_GROUPS-1:0] part_safety,
    input logic [SAFE_XBAR_GROUPS-1:0] xbar_safety,
    output safe_test_t safety_test,
    output logic safety_alarm
);

  typedef enum logic [5:0] {
    REG_ID = 6'h00,
    REG_BUILD = 6'h01,
    REG_STATUS = 6'h02,
    REG_ARM = 6'h03,
    REG_SCRUB_INTERVAL = 6'h04,
    REG_ECC_CTRL = 6'h05,
    REG_CLASS = 6'h06,
    REG_CLASS_ACTIVE = 6'h07,
    REG_CHIRP_TIME_LO = 6'h08,
    REG_CHIRP_TIME_HI = 6'h09,
    REG_FRAME_TIME_LO = 6'h0a,
    REG_FRAME_TIME_HI = 6'h0b,
    REG_CHIRP_COUNT = 6'h0c,
    REG_HANDOVER_STATUS = 6'h0d,
    REG_HANDOVER_IRQ_EN = 6'h0e
  } global_reg_e;

  localparam logic [REG_W-1:0] ID_VALUE = 32'h474c_4701;
  localparam logic [REG_W-1:0] BUILD_VALUE = {16'(SETS), 8'(NUM_PARTS), 8'(NUM_PORTS)};
  localparam logic [SCRUB_INTERVAL_W-1:0] SCRUB_RESET = SCRUB_INTERVAL_W'('h1000);
  localparam int FULL_TABLE_SHIFT = 8;
  localparam int HANDOVER_BUSY_SHIFT = 16;
  localparam int SPLIT_DEFERRED_SHIFT = 8;
  localparam int CLASS_ACCEL_SHIFT = 16;
  localparam int ARM_PORT_BIT = 16;
  localparam int PORT_SEL_W = $clog2(NUM_PORTS);
  localparam int PART_SEL_W = $clog2(NUM_PARTS);
  localparam int CHAN_FIELD_W = 3;

  // window bases, upper address bits
  localparam logic [15:9] PORT_WINDOW = 7'h01;
  localparam logic [15:8] CHAN_WINDOW = 8'h04;
  localparam logic [15:13] PART_WINDOW = 3'b001;

  function automatic logic [REG_W-1:0] pack_class(port_cfg_t [NUM_PORTS-1:0] ports);
    logic [REG_W-1:0] word;
    word = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      word[p] = ports[p].reserved;
      word[CLASS_ACCEL_SHIFT+p] = ports[p].accel;
    end
    return word;
  endfunction

  function automatic port_cfg_t [NUM_PORTS-1:0] unpack_class(logic [REG_W-1:0] word);
    port_cfg_t [NUM_PORTS-1:0] ports;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ports[p].reserved = word[p];
      ports[p].accel = word[CLASS_ACCEL_SHIFT+p];
    end
    return ports;
  endfunction

  // apb: one wait state, all responses registered
  logic [15:2] addr_q;
  logic access;
  logic pready_q;
  logic pslverr_q;
  logic [REG_W-1:0] prdata_q;
  logic resp_error;
  logic [REG_W-1:0] read_data;
  logic write_ok;

  assign access   = psel && penable && !pready_q;
  assign write_ok = access && pwrite && !resp_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_q <= '0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      if (psel && !penable) addr_q <= paddr[15:2];
      pready_q  <= access;
      pslverr_q <= access && resp_error;
      prdata_q  <= (access && !pwrite && !resp_error) ? read_data : '0;
    end
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // window decode
  logic sel_global;
  logic sel_port;
  logic sel_chan;
  logic sel_part;
  logic [PORT_W-1:0] port_index;
  logic [CHAN_FIELD_W-1:0] chan_index;
  logic [PART_W-1:0] part_index;
  logic [PORT_SEL_W-1:0] port_sel;
  logic [CHAN_IDX_W-1:0] chan_sel;
  logic [PART_SEL_W-1:0] part_sel;

  assign port_index = addr_q[5+:PORT_W];
  assign chan_index = addr_q[5+:CHAN_FIELD_W];
  assign part_index = addr_q[11+:PART_W];
  assign port_sel   = port_index[PORT_SEL_W-1:0];
  assign chan_sel   = chan_index[CHAN_IDX_W-1:0];
  assign part_sel   = part_index[PART_SEL_W-1:0];
  assign sel_global = addr_q[15:8] == '0;
  assign sel_port   = addr_q[15:9] == PORT_WINDOW && 32'(port_index) < NUM_PORTS;
  assign sel_chan   = addr_q[15:8] == CHAN_WINDOW && 32'(chan_index) < NUM_CHANS;
  assign sel_part   = addr_q[15:13] == PART_WINDOW && 32'(part_index) < NUM_PARTS;

  // global registers
  logic [NUM_PARTS-1:0] arm_part;
  logic arm_port;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval;
  logic ecc_single_mask;
  port_cfg_t [NUM_PORTS-1:0] class_shadow;
  port_cfg_t [NUM_PORTS-1:0] class_active;
  logic [TIME_W-1:0] chirp_time;
  logic [TIME_W-1:0] frame_time;
  logic [REG_W-1:0] chirp_hold;
  logic [REG_W-1:0] frame_hold;
  logic [REG_W-1:0] chirp_count;
  logic frame_parity;
  logic [NUM_PARTS-1:0] split_deferred;
  logic [NUM_PARTS-1:0] handover_status_done;
  logic [NUM_PARTS-1:0] handover_status_deferred;
  logic [NUM_PARTS-1:0] handover_irq_done;
  logic [NUM_PARTS-1:0] handover_irq_deferred;
  logic handover_irq;

  logic [5:0] global_index;
  logic global_hit;
  logic global_reject;
  logic [REG_W-1:0] global_data;
  logic [REG_W-1:0] global_merged;
  logic global_write;
  logic global_read;

  assign global_index = addr_q[7:2];

  always_comb begin
    global_hit = 1'b1;
    global_reject = 1'b0;
    global_data = '0;
    unique case (global_index)
      REG_ID: begin
        global_data   = ID_VALUE;
        global_reject = 1'b1;
      end
      REG_BUILD: begin
        global_data   = BUILD_VALUE;
        global_reject = 1'b1;
      end
      REG_STATUS: begin
        global_data[0] = init_done;
        global_data[FULL_TABLE_SHIFT+:NUM_PARTS] = full_table;
        global_data[HANDOVER_BUSY_SHIFT+:NUM_PARTS] = handover_busy;
        global_reject = 1'b1;
      end
      REG_ARM: begin
        global_data[NUM_PARTS-1:0] = arm_part;
        global_data[ARM_PORT_BIT]  = arm_port;
      end
      REG_SCRUB_INTERVAL: global_data[SCRUB_INTERVAL_W-1:0] = scrub_interval;
      REG_ECC_CTRL: global_data[0] = ecc_single_mask;
      REG_CLASS: global_data = pack_class(class_shadow);
      REG_CLASS_ACTIVE: begin
        global_data   = pack_class(class_active);
        global_reject = 1'b1;
      end
      REG_CHIRP_TIME_LO: begin
        global_data   = chirp_time[REG_W-1:0];
        global_reject = 1'b1;
      end
      REG_CHIRP_TIME_HI: begin
        global_data   = chirp_hold;
        global_reject = 1'b1;
      end
      REG_FRAME_TIME_LO: begin
        global_data   = frame_time[REG_W-1:0];
        global_reject = 1'b1;
      end
      REG_FRAME_TIME_HI: begin
        global_data   = frame_hold;
        global_reject = 1'b1;
      end
      REG_CHIRP_COUNT: begin
        global_data   = chirp_count;
        global_reject = 1'b1;
      end
      REG_HANDOVER_STATUS: begin
        global_data[NUM_PARTS-1:0] = handover_status_done;
        global_data[SPLIT_DEFERRED_SHIFT+:NUM_PARTS] = handover_status_deferred;
      end
      REG_HANDOVER_IRQ_EN: begin
        global_data[NUM_PARTS-1:0] = handover_irq_done;
        global_data[SPLIT_DEFERRED_SHIFT+:NUM_PARTS] = handover_irq_deferred;
      end
      default: global_hit = 1'b0;
    endcase
  end

  assign global_merged = strobe_merge(global_data, pwdata, pstrb);
  assign global_write  = write_ok && sel_global;
  assign global_read   = access && !pwrite && sel_global;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_interval <= SCRUB_RESET;
      ecc_single_mask <= 1'b0;
      class_shadow <= '0;
    end else if (global_write) begin
      if (global_index == REG_SCRUB_INTERVAL) scrub_interval <= global_merged[SCRUB_INTERVAL_W-1:0];
      if (global_index == REG_ECC_CTRL) ecc_single_mask <= global_merged[0];
      if (global_index == REG_CLASS) class_shadow <= unpack_class(global_merged);
    end
  end

  // arm bits: a frame start takes the sets armed before it, an arm in the same cycle waits
  logic [NUM_PARTS-1:0] arm_part_set;
  logic arm_port_set;
  logic [REG_W-1:0] arm_set;

  assign arm_set = (global_write && global_index == REG_ARM) ? strobe_merge('0, pwdata, pstrb) : '0;
  assign arm_part_set = arm_set[NUM_PARTS-1:0];
  assign arm_port_set = arm_set[ARM_PORT_BIT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_part <= '0;
      arm_port <= 1'b0;
    end else begin
      arm_part <= (frame_start ? '0 : arm_part) | arm_part_set;
      arm_port <= (frame_start ? 1'b0 : arm_port) | arm_port_set;
    end
  end

  // port classes and frame parity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_active <= '0;
      frame_parity <= 1'b0;
    end else if (frame_start) begin
      frame_parity <= !frame_parity;
      if (arm_port) class_active <= class_shadow;
    end
  end

  // time capture and chirp count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chirp_time  <= '0;
      frame_time  <= '0;
      chirp_count <= '0;
    end else begin
      if (chirp_start) chirp_time <= time_now;
      if (frame_start) begin
        frame_time  <= time_now;
        chirp_count <= 32'(chirp_start);
      end else if (chirp_start) begin
        chirp_count <= chirp_count + 32'd1;
      end
    end
  end

  // reading a low word latches its high word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chirp_hold <= '0;
      frame_hold <= '0;
    end else if (global_read) begin
      if (global_index == REG_CHIRP_TIME_LO) chirp_hold <= chirp_time[TIME_W-1:REG_W];
      if (global_index == REG_FRAME_TIME_LO) frame_hold <= frame_time[TIME_W-1:REG_W];
    end
  end

  // hand-over status: a pulse wins over a clearing write in the same cycle
  logic handover_write;
  logic [NUM_PARTS-1:0] clear_done;
  logic [NUM_PARTS-1:0] clear_deferred;

  assign handover_write = global_write && global_index == REG_HANDOVER_STATUS;
  assign clear_done = handover_write && pstrb[0] ? pwdata[NUM_PARTS-1:0] : '0;
  assign clear_deferred = handover_write && pstrb[1] ? pwdata[SPLIT_DEFERRED_SHIFT+:NUM_PARTS] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handover_status_done <= '0;
      handover_status_deferred <= '0;
      handover_irq_done <= '0;
      handover_irq_deferred <= '0;
    end else begin
      handover_status_done <= handover_done | (handover_status_done & ~clear_done);
      handover_status_deferred <= split_deferred | (handover_status_deferred & ~clear_deferred);
      if (global_write && global_index == REG_HANDOVER_IRQ_EN) begin
        handover_irq_done <= global_merged[NUM_PARTS-1:0];
        handover_irq_deferred <= global_merged[SPLIT_DEFERRED_SHIFT+:NUM_PARTS];
      end
    end
  end

  assign handover_irq = |{
    handover_status_done & handover_irq_done, handover_status_deferred & handover_irq_deferred
  };

  // safety registers
  logic safety_hit;
  logic safety_reject;
  logic [REG_W-1:0] safety_data;
  logic [REG_W-1:0] safety_status;
  logic safety_irq;

  glg_regs_safety u_safety (
      .clk(clk),
      .rst_n(rst_n),
      .addr(global_index),
      .write_en(global_write),
      .read_en(global_read),
      .wdata(pwdata),
      .wstrb(pstrb),
      .hit(safety_hit),
      .reject(safety_reject),
      .rdata(safety_data),
      .part_safety(part_safety),
      .xbar_safety(xbar_safety),
      .time_now(time_now),
      .status_word(safety_status),
      .irq(safety_irq),
      .alarm(safety_alarm),
      .test(safety_test)
  );

  // errors, deadline events and interrupts
  logic err_hit;
  logic err_reject;
  logic [REG_W-1:0] err_data;
  logic [NUM_PORTS-1:0] rd_over;
  logic [NUM_PORTS-1:0] wr_over;

  glg_regs_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .addr(global_index),
      .write_en(global_write),
      .wdata(pwdata),
      .wstrb(pstrb),
      .hit(err_hit),
      .reject(err_reject),
      .rdata(err_data),
      .port_evt(port_evt),
      .part_evt(part_evt),
      .chan_evt(chan_evt),
      .rd_over(rd_over),
      .wr_over(wr_over),
      .ecc_single_mask(ecc_single_mask),
      .other_error(handover_irq || safety_irq),
      .irq_error(irq_error),
      .irq_deadline(irq_deadline)
  );

  // ports
  logic [NUM_PORTS-1:0] port_hit;
  logic [NUM_PORTS-1:0] port_reject;
  logic [NUM_PORTS-1:0][REG_W-1:0] port_data;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    glg_regs_stream u_stream (
        .clk(clk),
        .rst_n(rst_n),
        .addr(addr_q[4:2]),
        .write_en(write_ok && sel_port && port_index == PORT_W'(p)),
        .wdata(pwdata),
        .wstrb(pstrb),
        .hit(port_hit[p]),
        .reject(port_reject[p]),
        .rdata(port_data[p]),
        .chirp_start(chirp_start),
        .rd_bytes(rd_bytes[p]),
        .wr_bytes(wr_bytes[p]),
        .rsv_conflict(port_evt[p].rsv_conflict),
        .rsv_late(port_evt[p].rsv_late),
        .rd_over(rd_over[p]),
        .wr_over(wr_over[p])
    );
  end

  // dram channels
  logic [NUM_CHANS-1:0] chan_hit;
  logic [NUM_CHANS-1:0] chan_reject;
  logic [NUM_CHANS-1:0][REG_W-1:0] chan_data;
  logic [NUM_CHANS-1:0] dram_enable;
  dram_timing_t [NUM_CHANS-1:0] dram_timing;

  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_chan
    glg_regs_dram u_dram (
        .clk(clk),
        .rst_n(rst_n),
        .addr(addr_q[4:2]),
        .write_en(write_ok && sel_chan && chan_index == CHAN_FIELD_W'(c)),
        .wdata(pwdata),
        .wstrb(pstrb),
        .hit(chan_hit[c]),
        .reject(chan_reject[c]),
        .rdata(chan_data[c]),
        .enable(dram_enable[c]),
        .timing(dram_timing[c])
    );
  end

  // partitions
  logic [NUM_PARTS-1:0] part_hit;
  logic [NUM_PARTS-1:0] part_reject;
  logic [NUM_PARTS-1:0][REG_W-1:0] part_data;
  part_cfg_t [NUM_PARTS-1:0] part_active;
  part_cfg_t [NUM_PARTS-1:0] part_prev;
  slot_entry_t [NUM_PARTS-1:0][SLOT_ENTRIES-1:0] part_slots;

  for (genvar k = 0; k < NUM_PARTS; k++) begin : g_part
    glg_regs_part u_part (
        .clk(clk),
        .rst_n(rst_n),
        .setup(psel && !penable),
        .setup_addr(paddr[10:2]),
        .setup_wdata(pwdata),
        .setup_wstrb(pstrb),
        .write_en(write_ok && sel_part && part_index == PART_W'(k)),
        .hit(part_hit[k]),
        .reject(part_reject[k]),
        .rdata(part_data[k]),
        .frame_start(frame_start),
        .apply(frame_start && arm_part[k]),
        .handover_busy(handover_busy[k]),
        .split_deferred(split_deferred[k]),
        .active(part_active[k]),
        .prev(part_prev[k]),
        .slots(part_slots[k])
    );
  end

  // response select
  always_comb begin
    resp_error = 1'b1;
    read_data  = '0;
    if (sel_global && global_hit) begin
      resp_error = pwrite && global_reject;
      read_data  = global_data;
    end else if (sel_global && err_hit) begin
      resp_error = pwrite && err_reject;
      read_data  = err_data;
    end else if (sel_global && safety_hit) begin
      resp_error = pwrite && safety_reject;
      read_data  = safety_data;
    end else if (sel_port && port_hit[port_sel]) begin
      resp_error = pwrite && port_reject[port_sel];
      read_data  = port_data[port_sel];
    end else if (sel_chan && chan_hit[chan_sel]) begin
      resp_error = pwrite && chan_reject[chan_sel];
      read_data  = chan_data[chan_sel];
    end else if (sel_part && part_hit[part_sel]) begin
      resp_error = pwrite && part_reject[part_sel];
      read_data  = part_data[part_sel];
    end
  end

  // modes
  assign cfg.part = part_active;
  assign cfg.part_prev = part_prev;
  assign cfg.slots = part_slots;
  assign cfg.port = class_active;
  assign cfg.frame_parity = frame_parity;
  assign cfg.dram_enable = dram_enable;
  assign cfg.dram_timing = dram_timing;
  assign cfg.scrub_interval = scrub_interval;
  assign cfg.ecc_single_mask = ecc_single_mask;

endmodule
