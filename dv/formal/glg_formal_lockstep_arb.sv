module glg_formal_lockstep_arb
  import glg_pkg::*;
#(
    localparam int RSP_DEPTH = 8,
    localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1),
    localparam int COMPARE_W = 14 + 2 * RSP_COUNT_W + 8 + ROW_W
) (
    input logic clk,
    input logic rst_n,

    // every input of the main copy
    input logic init_done,
    input logic owned,
    input logic [WAYS-1:0] handover_ways,
    input logic lane_valid,
    input logic lane_internal,
    input bank_op_e lane_op,
    input logic [ROW_W-1:0] lane_row,
    input logic cache_valid,
    input logic cache_internal,
    input bank_op_e cache_op,
    input logic [ROW_W-1:0] cache_row,
    input logic [RSP_COUNT_W-1:0] rrsp_count,
    input logic [RSP_COUNT_W-1:0] wrsp_count,
    input logic bank_rd_push,
    input logic bank_wr_push,
    input logic rmw_wr_ready,
    input logic scrub_valid,
    input logic [ROW_W-1:0] scrub_row,

    // an upset of the copy's delayed inputs, allowed only in the cover task
    input logic fault,
    input logic [63:0] fault_mask
);

  typedef struct packed {
    logic init_done;
    logic owned;
    logic [WAYS-1:0] handover_ways;
    logic lane_valid;
    logic lane_internal;
    bank_op_e lane_op;
    logic [ROW_W-1:0] lane_row;
    logic cache_valid;
    logic cache_internal;
    bank_op_e cache_op;
    logic [ROW_W-1:0] cache_row;
    logic [RSP_COUNT_W-1:0] rrsp_count;
    logic [RSP_COUNT_W-1:0] wrsp_count;
    logic bank_rd_push;
    logic bank_wr_push;
    logic rmw_wr_ready;
    logic scrub_valid;
    logic [ROW_W-1:0] scrub_row;
  } pick_in_t;

  pick_in_t main_in;
  pick_in_t delayed_in;
  pick_in_t copy_in;

  assign main_in = '{
          init_done: init_done,
          owned: owned,
          handover_ways: handover_ways,
          lane_valid: lane_valid,
          lane_internal: lane_internal,
          lane_op: lane_op,
          lane_row: lane_row,
          cache_valid: cache_valid,
          cache_internal: cache_internal,
          cache_op: cache_op,
          cache_row: cache_row,
          rrsp_count: rrsp_count,
          wrsp_count: wrsp_count,
          bank_rd_push: bank_rd_push,
          bank_wr_push: bank_wr_push,
          rmw_wr_ready: rmw_wr_ready,
          scrub_valid: scrub_valid,
          scrub_row: scrub_row
      };

  // main copy
  logic [COMPARE_W-1:0] main_compare;
  logic [COMPARE_W-1:0] main_delayed;
  logic [COMPARE_W-1:0] copy_compare;
  logic copy_rst_n;
  logic mismatch;

  glg_be_arb_pick #(
      .RSP_DEPTH(RSP_DEPTH)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(main_in.init_done),
      .owned(main_in.owned),
      .handover_ways(main_in.handover_ways),
      .lane_valid(main_in.lane_valid),
      .lane_internal(main_in.lane_internal),
      .lane_op(main_in.lane_op),
      .lane_row(main_in.lane_row),
      .cache_valid(main_in.cache_valid),
      .cache_internal(main_in.cache_internal),
      .cache_op(main_in.cache_op),
      .cache_row(main_in.cache_row),
      .rrsp_count(main_in.rrsp_count),
      .wrsp_count(main_in.wrsp_count),
      .bank_rd_push(main_in.bank_rd_push),
      .bank_wr_push(main_in.bank_wr_push),
      .rmw_wr_ready(main_in.rmw_wr_ready),
      .scrub_valid(main_in.scrub_valid),
      .scrub_row(main_in.scrub_row),
      .pick_rmw_write(),
      .pick_scrub(),
      .pick_lane(),
      .pick_cache(),
      .lane_pop(),
      .cache_pop(),
      .refuse_take(),
      .refuse_rd_push(),
      .refuse_wr_push(),
      .cmd_valid(),
      .rmw_open_row(),
      .compare(main_compare)
  );

  // pipes and copy
  glg_lockstep_pipe #(
      .WIDTH($bits(pick_in_t)),
      .DEPTH(LOCKSTEP_DELAY)
  ) u_in_pipe (
      .clk(clk),
      .in_value(main_in),
      .out_value(delayed_in)
  );

  glg_lockstep_pipe #(
      .WIDTH(1),
      .DEPTH(LOCKSTEP_DELAY)
  ) u_rst_pipe (
      .clk(clk),
      .in_value(rst_n),
      .out_value(copy_rst_n)
  );

  glg_lockstep_pipe #(
      .WIDTH(COMPARE_W),
      .DEPTH(LOCKSTEP_DELAY)
  ) u_out_pipe (
      .clk(clk),
      .in_value(main_compare),
      .out_value(main_delayed)
  );

  assign copy_in = delayed_in ^ (fault ? fault_mask[$bits(pick_in_t)-1:0] : '0);

  glg_be_arb_pick #(
      .RSP_DEPTH(RSP_DEPTH)
  ) u_pick_copy (
      .clk(clk),
      .rst_n(copy_rst_n),
      .init_done(copy_in.init_done),
      .owned(copy_in.owned),
      .handover_ways(copy_in.handover_ways),
      .lane_valid(copy_in.lane_valid),
      .lane_internal(copy_in.lane_internal),
      .lane_op(copy_in.lane_op),
      .lane_row(copy_in.lane_row),
      .cache_valid(copy_in.cache_valid),
      .cache_internal(copy_in.cache_internal),
      .cache_op(copy_in.cache_op),
      .cache_row(copy_in.cache_row),
      .rrsp_count(copy_in.rrsp_count),
      .wrsp_count(copy_in.wrsp_count),
      .bank_rd_push(copy_in.bank_rd_push),
      .bank_wr_push(copy_in.bank_wr_push),
      .rmw_wr_ready(copy_in.rmw_wr_ready),
      .scrub_valid(copy_in.scrub_valid),
      .scrub_row(copy_in.scrub_row),
      .pick_rmw_write(),
      .pick_scrub(),
      .pick_lane(),
      .pick_cache(),
      .lane_pop(),
      .cache_pop(),
      .refuse_take(),
      .refuse_rd_push(),
      .refuse_wr_push(),
      .cmd_valid(),
      .rmw_open_row(),
      .compare(copy_compare)
  );

  glg_lockstep_cmp #(
      .WIDTH(COMPARE_W),
      .BASE (0)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .main_value(main_delayed),
      .copy_value(copy_compare),
      .inject(1'b0),
      .inject_index('0),
      .enable(),
      .mismatch(mismatch)
  );

  // reset in the first cycle, any reset pattern after it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

`ifndef GLG_FORMAL_FAULTS
  always_comb begin
    assume (!fault);
  end
`endif

  // proved
  always_comb begin
    if (started) begin
      assert (!mismatch);
    end
  end

  // reachability
  always_comb begin
    if (started) begin
      cover (mismatch);
    end
  end

endmodule
