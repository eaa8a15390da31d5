module glg_slot_sched_chk
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [SLOT_IDX_W-1:0] slot_index,
    input logic [SLOT_DUR_W-1:0] slot_count,
    input logic [SLOT_IDX_W-1:0] len_m1,
    input logic [SLOT_DUR_W-1:0] dur_m1,
    input grant_t grant,
    input grant_t local_grant
);

  localparam int LOCAL_DELAY = GRANT_LEAD - LOCAL_LEAD;
  localparam int AGE_W = $clog2(LOCAL_DELAY + 1);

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
  assert property (@(posedge clk) disable iff (!rst_n) slot_index <= len_m1);

  a_count_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_count <= dur_m1);

  // reference delay line for the local copy
  grant_t [LOCAL_DELAY-1:0] grant_history;

  always_ff @(posedge clk) begin
    grant_history <= {grant_history[LOCAL_DELAY-2:0], grant};
  end

  a_local_is_delayed_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      age == AGE_W'(LOCAL_DELAY) |-> local_grant == grant_history[LOCAL_DELAY-1]);

  // reset value from the cycle after a reset cycle, so both stay still in reset
  a_grant_reset :
  assert property (@(posedge clk) $past(!rst_n) |-> grant == '0);

  a_local_reset :
  assert property (@(posedge clk) $past(!rst_n) |-> local_grant == '0);

endmodule

bind glg_slot_sched glg_slot_sched_chk u_slot_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_index(slot_index),
    .slot_count(slot_count),
    .len_m1(len_m1),
    .dur_m1(dur_m1),
    .grant(grant),
    .local_grant(local_grant)
);
