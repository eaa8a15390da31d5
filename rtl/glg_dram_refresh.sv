module glg_dram_refresh
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // only the refresh fields of the timing set are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input dram_timing_t timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic enable,
    input logic [9:0] settle,
    input logic settle_valid,

    // refresh issued this cycle
    input logic ref_issue,

    // start-up sequence
    output logic init_pre,
    output logic [DRAM_BANK_W-1:0] init_bank,
    output logic running,

    // the next bank in rotation
    output logic [DRAM_BANK_W-1:0] ref_bank,
    output logic ref_due,
    output logic ref_force,

    // the same in the next cycle, after the refresh of this one
    output logic running_next,
    output logic [DRAM_BANK_W-1:0] ref_bank_next,
    output logic ref_force_next
);

  typedef enum logic [1:0] {
    INIT_IDLE,
    INIT_SETTLE,
    INIT_PRECHARGE,
    INIT_REFRESH
  } init_state_e;

  localparam int OWED_W = 5;

  init_state_e state;
  init_state_e state_next;
  logic [9:0] settle_count;
  logic [9:0] settle_next;
  logic [15:0] interval_count;
  logic [15:0] interval_next;
  logic [OWED_W-1:0] owed;
  logic [OWED_W-1:0] owed_next;
  logic tick;

  assign init_pre = state == INIT_PRECHARGE;
  assign init_bank = ref_bank;
  assign tick = running && interval_count == '0;

  // start-up: wait out any command from before reset, close every bank,
  // then refresh every bank once
  always_comb begin
    state_next   = state;
    settle_next  = settle_count;
    running_next = running;
    unique case (state)
      INIT_IDLE: begin
        if (enable && settle_valid && !running) begin
          state_next  = INIT_SETTLE;
          settle_next = settle;
        end
      end
      INIT_SETTLE: begin
        if (settle_count == '0) state_next = INIT_PRECHARGE;
        else settle_next = settle_count - 1'b1;
      end
      INIT_PRECHARGE: begin
        if (enable && ref_bank == 4'(DRAM_BANKS - 1)) state_next = INIT_REFRESH;
      end
      INIT_REFRESH: begin
        if (owed == OWED_W'(1) && ref_issue) begin
          state_next   = INIT_IDLE;
          running_next = 1'b1;
        end
      end
      default: state_next = INIT_IDLE;
    endcase
  end

  // rotation: one refresh owed every interval
  always_comb begin
    ref_bank_next = ref_bank;
    owed_next = owed;
    if (state == INIT_PRECHARGE) begin
      if (enable) ref_bank_next = ref_bank + 1'b1;
      if (enable && ref_bank == 4'(DRAM_BANKS - 1)) owed_next = OWED_W'(DRAM_BANKS);
    end else begin
      if (ref_issue) ref_bank_next = ref_bank + 1'b1;
      if (tick && !ref_issue && owed != '1) owed_next = owed + 1'b1;
      else if (!tick && ref_issue) owed_next = owed - 1'b1;
    end

    if (!running || interval_count == '0) begin
      interval_next = (timing.t_refipb == '0) ? '0 : timing.t_refipb - 1'b1;
    end else begin
      interval_next = interval_count - 1'b1;
    end
  end

  // The forced state is registered like the rest, so that the scheduler can register its
  // bank masks from the value of the next cycle. A change of the postpone limit therefore
  // counts from the next cycle, and the limit changes only while the channel is disabled.
  assign ref_force_next = state_next == INIT_REFRESH
      || (running_next && owed_next > OWED_W'(timing.ref_postpone));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= INIT_IDLE;
      settle_count <= '0;
      running <= 1'b0;
      interval_count <= '0;
      owed <= '0;
      ref_bank <= '0;
      ref_force <= 1'b0;
    end else begin
      state <= state_next;
      settle_count <= settle_next;
      running <= running_next;
      interval_count <= interval_next;
      owed <= owed_next;
      ref_bank <= ref_bank_next;
      ref_force <= ref_force_next;
    end
  end

  assign ref_due = owed != '0 && (running || state == INIT_REFRESH);

endmodule
