module glg_slot_sched_chk
  import glg_pkg::*;
#(
    parameter int PART = 0
) (
    input logic clk,
    input logic rst_n,
    input logic frame_start,
    input logic [SLOT_IDX_W-1:0] slot_index,
    input logic [SLOT_DUR_W-1:0] slot_count,
    input logic [SLOT_IDX_W-1:0] len_m1,
    input logic [SLOT_DUR_W-1:0] dur_m1,
    input grant_t grant,
    input grant_t local_grant,
    input safe_test_t test,
    input logic sched_error,
    input logic parity_error
);

  localparam int LOCAL_DELAY = GRANT_LEAD - LOCAL_LEAD;
  localparam int AGE_W = $clog2(LOCAL_DELAY + 1);
  localparam int FRAME_GAP = 4;
  localparam int SCHED_VECTOR_W = NUM_PORTS + 258;
  localparam int TEST_REPORT_DELAY = 3;

  // Fault tests upset the main copy on purpose, which breaks its own invariants as well as
  // the error flags, so every check of the main copy is off under +glg_faults.
  bit faults;

  initial faults = $test$plusargs("glg_faults");

  logic [AGE_W-1:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (age != AGE_W'(LOCAL_DELAY)) begin
      age <= age + 1'b1;
    end
  end

  // index and count stay inside the active table
  a_index_in_table :
  assert property (@(posedge clk) disable iff (!rst_n || faults) slot_index <= len_m1);

  a_count_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n || faults) slot_count <= dur_m1);

  // reference delay line for the local copy
  grant_t [LOCAL_DELAY-1:0] grant_history;

  always_ff @(posedge clk) begin
    grant_history <= {grant_history[LOCAL_DELAY-2:0], grant};
  end

  a_local_is_delayed_grant :
  assert property (@(posedge clk) disable iff (!rst_n || faults)
      age == AGE_W'(LOCAL_DELAY) |-> local_grant == grant_history[LOCAL_DELAY-1]);

  // reset value from the cycle after a reset cycle, so both stay still in reset
  a_grant_reset :
  assert property (@(posedge clk) $past(!rst_n) |-> grant == '0);

  a_local_reset :
  assert property (@(posedge clk) $past(!rst_n) |-> local_grant == '0);

  // A self-test is reported three cycles after its request reaches the scheduler. A COMPARE
  // index beyond the vector inverts nothing, so it excuses no report.
  logic compare_test;
  logic parity_test;
  logic [TEST_REPORT_DELAY-1:0] compare_due;
  logic [TEST_REPORT_DELAY-1:0] parity_due;

  assign compare_test = safe_test_hit(
      test, SAFE_TEST_COMPARE, SAFE_SCHED, PART_W'(PART)
  ) && 32'(test.index) < SCHED_VECTOR_W;
  assign parity_test = safe_test_hit(test, SAFE_TEST_PARITY, SAFE_PARITY, PART_W'(PART));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_due <= '0;
      parity_due  <= '0;
    end else begin
      compare_due <= {compare_due[TEST_REPORT_DELAY-2:0], compare_test};
      parity_due  <= {parity_due[TEST_REPORT_DELAY-2:0], parity_test};
    end
  end

  // lockstep and check bits
  a_no_sched_error :
  assert property (@(posedge clk) disable iff (!rst_n || faults)
      sched_error |-> compare_due[TEST_REPORT_DELAY-1]);

  a_no_parity_error :
  assert property (@(posedge clk) disable iff (!rst_n || faults)
      parity_error |-> parity_due[TEST_REPORT_DELAY-1]);

  // input rule: frame starts at least FRAME_GAP cycles apart
  logic [FRAME_GAP-2:0] frame_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_history <= '0;
    end else begin
      frame_history <= {frame_history[FRAME_GAP-3:0], frame_start};
    end
  end

  a_frame_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> frame_history == '0);

endmodule

bind glg_slot_sched glg_slot_sched_chk #(
    .PART(PART)
) u_slot_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .frame_start(frame_start),
    .slot_index(u_main.slot_index),
    .slot_count(u_main.slot_count),
    .len_m1(len_m1),
    .dur_m1(dur_m1),
    .grant(grant),
    .local_grant(local_grant),
    .test(test),
    .sched_error(sched_error),
    .parity_error(parity_error)
);
