module glg_regs_chk
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apb4
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [REG_W-1:0] pwdata,
    input logic [REG_STRB_W-1:0] pstrb,
    input logic [REG_W-1:0] prdata,
    input logic pready,
    input logic pslverr,

    // shadow and active sets
    input logic frame_start,
    input logic [NUM_PARTS-1:0] arm_part,
    input logic [NUM_PARTS-1:0] arm_part_set,
    input logic arm_port,
    input logic arm_port_set,
    input part_cfg_t [NUM_PARTS-1:0] part_active,
    input slot_entry_t [NUM_PARTS-1:0][SLOT_ENTRIES-1:0] part_slots,
    input port_cfg_t [NUM_PORTS-1:0] class_active,
    input logic frame_parity,
    input logic [NUM_CHANS-1:0] dram_enable,
    input dram_timing_t [NUM_CHANS-1:0] dram_timing,

    // safety reports and their self-test
    input logic [NUM_PARTS-1:0][SAFE_PART_GROUPS-1:0] part_safety,
    input logic [SAFE_XBAR_GROUPS-1:0] xbar_safety,
    input safe_test_t safety_test,
    input logic [REG_W-1:0] safety_status
);

  // tests that inject faults pass +glg_faults
  bit faults;

  initial faults = $test$plusargs("glg_faults");

  // A $past value in the first cycle after a reset of one cycle still comes from before the
  // reset, so the properties that sample the cycle before are off in that cycle.
  logic past_rst_n;

  always_ff @(posedge clk) begin
    past_rst_n <= rst_n;
  end

  // requester rules
  a_penable_in_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  // the request stays as it is from the setup cycle to the end of the access, which the
  // partition registers rely on when they take it in the setup cycle
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !(penable && pready) |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb}
  ));

  // completer response
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) pready |-> $past(
      psel && penable && !pready
  ));

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pslverr |-> prdata == '0);

  // frame start
  a_arm_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |=> arm_part == $past(
      arm_part_set
  ) && arm_port == $past(
      arm_port_set
  ));

  // a fault test may upset the active table itself
  a_active_held :
  assert property (@(posedge clk) disable iff (!rst_n || faults) !frame_start |=> $stable(
      part_active
  ) && $stable(
      part_slots
  ) && $stable(
      class_active
  ));

  // frame starts at least four cycles apart, so that both scheduler copies load their table
  // summaries before the next apply
  logic [2:0] frame_history;

  always_ff @(posedge clk) begin
    if (!rst_n) frame_history <= '0;
    else frame_history <= {frame_history[1:0], frame_start};
  end

  a_frame_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> frame_history == '0);

  a_parity_toggles :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> frame_parity == ($past(
      frame_parity
  ) ^ $past(
      frame_start
  )));

  // Self-test reports. A COMPARE or PARITY test reaches the registers' inputs as a report
  // three cycles after its request leaves them. An OWNER test is reported at the next access
  // of its quadrant, whenever that comes, so it excuses one later OWNER report of its partition.
  localparam int TEST_REPORT_DELAY = 3;
  localparam int XBAR_STATUS_SHIFT = 16;
  localparam int PARITY_GROUP = int'(SAFE_PARITY);
  localparam int OWNER_GROUP = int'(SAFE_OWNER);

  logic [NUM_PARTS-1:0][SAFE_PART_GROUPS-1:0] part_test;
  logic [SAFE_XBAR_GROUPS-1:0] xbar_test;
  logic [TEST_REPORT_DELAY-1:0][NUM_PARTS-1:0][SAFE_PART_GROUPS-1:0] part_test_due;
  logic [TEST_REPORT_DELAY-1:0][SAFE_XBAR_GROUPS-1:0] xbar_test_due;
  logic [NUM_PARTS-1:0][QUADS-1:0] owner_test_pending;
  logic [NUM_PARTS-1:0][SAFE_PART_GROUPS-1:0] part_excused;

  always_comb begin
    for (int k = 0; k < NUM_PARTS; k++) begin
      for (int g = 0; g < SAFE_PART_GROUPS; g++) begin
        part_test[k][g] = safe_test_hit(
          safety_test,
          g == PARITY_GROUP ? SAFE_TEST_PARITY : SAFE_TEST_COMPARE,
          safe_group_e'(g),
          PART_W'(k)
        );
      end
      part_test[k][OWNER_GROUP] = 1'b0;
    end
    for (int g = 0; g < SAFE_XBAR_GROUPS; g++) begin
      xbar_test[g] =
          safe_test_hit(safety_test, SAFE_TEST_COMPARE, safe_group_e'(int'(SAFE_XREQ) + g), '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_test_due <= '0;
      xbar_test_due <= '0;
    end else begin
      part_test_due <= {part_test_due[TEST_REPORT_DELAY-2:0], part_test};
      xbar_test_due <= {xbar_test_due[TEST_REPORT_DELAY-2:0], xbar_test};
    end
  end

  // an owner report clears the lowest pending quadrant, since the report does not name one
  for (genvar k = 0; k < NUM_PARTS; k++) begin : g_owner_test
    logic [QUADS-1:0] owner_test_quad;
    logic [QUADS-1:0] owner_test_lowest;

    assign owner_test_quad = safe_test_hit(
        safety_test, SAFE_TEST_OWNER, SAFE_OWNER, PART_W'(k)
    ) ? QUADS'(1) << safety_test.quad : '0;
    assign owner_test_lowest = owner_test_pending[k] & -owner_test_pending[k];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owner_test_pending[k] <= '0;
      end else if (part_safety[k][OWNER_GROUP]) begin
        owner_test_pending[k] <= (owner_test_pending[k] & ~owner_test_lowest) | owner_test_quad;
      end else begin
        owner_test_pending[k] <= owner_test_pending[k] | owner_test_quad;
      end
    end

    always_comb begin
      part_excused[k] = part_test_due[TEST_REPORT_DELAY-1][k];
      part_excused[k][OWNER_GROUP] = owner_test_pending[k] != '0;
    end
  end

  // status bits set by a report that no self-test explains, held while the bit stays set
  logic [REG_W-1:0] unexplained_report;
  logic [REG_W-1:0] unexplained;

  always_comb begin
    unexplained_report = '0;
    unexplained_report[NUM_PARTS*SAFE_PART_GROUPS-1:0] = part_safety & ~part_excused;
    unexplained_report[XBAR_STATUS_SHIFT+:SAFE_XBAR_GROUPS] =
        xbar_safety & ~xbar_test_due[TEST_REPORT_DELAY-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) unexplained <= '0;
    else unexplained <= (unexplained & safety_status) | unexplained_report;
  end

  // no lockstep, parity or ownership error without a fault
  a_no_safety_error :
  assert property (@(posedge clk) disable iff (!rst_n || faults)
      (safety_status & unexplained) == '0);

  for (genvar k = 0; k < NUM_PARTS; k++) begin : g_part
    a_split_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        !part_active[k].split[0] && part_active[k].split <= SPLIT_W'(WAYS));
  end

  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_chan
    a_timing_frozen :
    assert property (@(posedge clk) disable iff (!rst_n) dram_enable[c] |=> $stable(
        dram_timing[c]
    ));
  end

endmodule

bind glg_regs glg_regs_chk u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .frame_start(frame_start),
    .arm_part(arm_part),
    .arm_part_set(arm_part_set),
    .arm_port(arm_port),
    .arm_port_set(arm_port_set),
    .part_active(part_active),
    .part_slots(part_slots),
    .class_active(class_active),
    .frame_parity(frame_parity),
    .dram_enable(dram_enable),
    .dram_timing(dram_timing),
    .part_safety(part_safety),
    .xbar_safety(xbar_safety),
    .safety_test(safety_test),
    .safety_status(safety_status)
);
