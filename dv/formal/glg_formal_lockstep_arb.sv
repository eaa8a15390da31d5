module glg_formal_lockstep_arb
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // every input of the quadrant
    input logic init_done,
    input logic owned,
    input logic [WAYS-1:0] handover_ways,
    input logic lane_valid,
    input sreq_t lane_req,
    input logic [SLICES-1:0] cache_valid,
    input sreq_t [SLICES-1:0] cache_req,
    input logic rmw_wr_ready,
    input logic scrub_valid,
    input logic [ROW_W-1:0] scrub_row,
    input logic rd_valid,
    input bank_rd_t rd,
    input logic ack_valid,
    input bank_ack_t ack,
    input logic rrsp_ready,
    input logic wrsp_ready,
    input logic inject,
    input logic [SAFE_INDEX_W-1:0] inject_index
);

  // unit under proof
  logic lane_ready;
  logic [SLICES-1:0] cache_ready;
  logic cmd_valid;
  logic mismatch;

  glg_be_arb_quad #(
      .Q(0)
  ) u_quad (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .owned(owned),
      .handover_ways(handover_ways),
      .lane_valid(lane_valid),
      .lane_req(lane_req),
      .lane_ready(lane_ready),
      .cache_valid(cache_valid),
      .cache_req(cache_req),
      .cache_ready(cache_ready),
      .held_ways(),
      .cmd_valid(cmd_valid),
      .cmd(),
      .rmw_wr_ready(rmw_wr_ready),
      .scrub_valid(scrub_valid),
      .scrub_row(scrub_row),
      .rd_valid(rd_valid),
      .rd(rd),
      .ack_valid(ack_valid),
      .ack(ack),
      .rrsp_valid(),
      .rrsp(),
      .rrsp_ready(rrsp_ready),
      .wrsp_valid(),
      .wrsp(),
      .wrsp_ready(wrsp_ready),
      .int_rd_valid(),
      .int_rd(),
      .int_ack_valid(),
      .int_ack(),
      .inject(inject),
      .inject_index(inject_index),
      .mismatch(mismatch)
  );

  // input rules
  logic  started = 1'b0;
  logic  lane_waiting;
  sreq_t lane_last;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    lane_waiting <= lane_valid && !lane_ready;
    lane_last <= lane_req;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (started && lane_waiting) begin
      assume (lane_valid && lane_req == lane_last);
    end
    assume (!inject);
  end

  // The no-mismatch assertion is left out of the cover task, whose script frees the copy's
  // delayed inputs.
`ifndef GLG_FORMAL_FAULTS
  always_comb begin
    if (started) begin
      assert (!mismatch);
    end
  end
`endif

  // reachability
  always_comb begin
    if (started && rst_n) begin
      cover (mismatch);
      cover (lane_waiting && cmd_valid);
    end
  end

endmodule
