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

    // refresh issued this cycle
    input logic ref_issue,

    // start-up sequence
    output logic init_pre,
    output logic [DRAM_BANK_W-1:0] init_bank,
    output logic running,

    // the next bank in rotation
    output logic [DRAM_BANK_W-1:0] ref_bank,
    output logic ref_due,
    output logic ref_force
);

  typedef enum logic [1:0] {
    INIT_IDLE,
    INIT_SETTLE,
    INIT_PRECHARGE,
    INIT_REFRESH
  } init_state_e;

  localparam int OWED_W = 5;

  init_state_e state;
  logic [9:0] settle_count;
  logic [15:0] interval_count;
  logic [OWED_W-1:0] owed;
  logic tick;

  assign init_pre = state == INIT_PRECHARGE;
  assign init_bank = ref_bank;
  assign tick = running && interval_count == '0;

  // start-up: wait out any command from before reset, close every bank,
  // then refresh every bank once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= INIT_IDLE;
      settle_count <= '0;
      running <= 1'b0;
    end else begin
      unique case (state)
        INIT_IDLE: begin
          if (enable && !running) begin
            state <= INIT_SETTLE;
            settle_count <= settle;
          end
        end
        INIT_SETTLE: begin
          if (settle_count == '0) state <= INIT_PRECHARGE;
          else settle_count <= settle_count - 1'b1;
        end
        INIT_PRECHARGE: begin
          if (enable && ref_bank == 4'(DRAM_BANKS - 1)) state <= INIT_REFRESH;
        end
        INIT_REFRESH: begin
          if (owed == OWED_W'(1) && ref_issue) begin
            state   <= INIT_IDLE;
            running <= 1'b1;
          end
        end
        default: state <= INIT_IDLE;
      endcase
    end
  end

  // rotation: one refresh owed every interval
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      interval_count <= '0;
      owed <= '0;
      ref_bank <= '0;
    end else begin
      if (state == INIT_PRECHARGE) begin
        if (enable) ref_bank <= ref_bank + 1'b1;
        if (enable && ref_bank == 4'(DRAM_BANKS - 1)) owed <= OWED_W'(DRAM_BANKS);
      end else begin
        if (ref_issue) ref_bank <= ref_bank + 1'b1;
        if (tick && !ref_issue && owed != '1) owed <= owed + 1'b1;
        else if (!tick && ref_issue) owed <= owed - 1'b1;
      end

      if (!running || interval_count == '0) begin
        interval_count <= (timing.t_refipb == '0) ? '0 : timing.t_refipb - 1'b1;
      end else begin
        interval_count <= interval_count - 1'b1;
      end
    end
  end

  assign ref_due   = owed != '0 && (running || state == INIT_REFRESH);
  assign ref_force = state == INIT_REFRESH || (running && owed > OWED_W'(timing.ref_postpone));

endmodule
