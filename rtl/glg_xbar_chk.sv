module glg_xbar_chk
  import glg_pkg::*;
#(
    localparam int SP_LANES = NUM_PARTS * QUADS,
    localparam int LANES = SP_LANES + NUM_CHANS,
    localparam int STREAMS = 2 * NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

    // port side, read stream of port p at 2p and write stream at 2p + 1
    input logic [STREAMS-1:0] req_valid,
    input logic [STREAMS-1:0] req_ready,
    input sreq_t [STREAMS-1:0] req,
    input logic [NUM_PORTS-1:0] rrsp_ready,
    input logic [NUM_PORTS-1:0] wrsp_ready,
    input logic [NUM_PORTS-1:0] rsv_rd_valid,
    input rsv_req_t [NUM_PORTS-1:0] rsv_rd_req,
    input logic [NUM_PORTS-1:0][PART_W-1:0] rsv_rd_part,
    input logic [NUM_PORTS-1:0][QUAD_W-1:0] rsv_rd_quad,
    input logic [NUM_PORTS-1:0] rsv_wr_valid,
    input logic [NUM_PORTS-1:0][PART_W-1:0] rsv_wr_part,
    input logic [NUM_PORTS-1:0][QUAD_W-1:0] rsv_wr_quad,
    input logic [NUM_PORTS-1:0] rsv_ret_valid,

    // partition side
    input logic [LANES-1:0] lane_valid,
    input logic [LANES-1:0] lane_ready,
    input sreq_t [LANES-1:0] lane_req,
    input logic [LANES-1:0] src_rrsp_valid,
    input logic [LANES-1:0] src_rrsp_ready,
    input rrsp_t [LANES-1:0] src_rrsp,
    input logic [LANES-1:0] src_wrsp_valid,
    input logic [LANES-1:0] src_wrsp_ready,
    input wrsp_t [LANES-1:0] src_wrsp,
    input logic [SP_LANES-1:0] rsv_lane_valid,
    input logic [SP_LANES-1:0] rsv_src_valid,
    input rsv_rsp_t [SP_LANES-1:0] rsv_src,

    // lockstep arbiter copies
    input safe_test_t test,
    input logic [SAFE_XBAR_GROUPS-1:0] xbar_error,

    // request buffers and the network of each partition
    input logic [STREAMS-1:0] head_valid,
    input logic [STREAMS-1:0] head_pop,
    input logic [NUM_PARTS-1:0][STREAMS-1:0] part_pop
);

  localparam int RET_STAGES = 2;

  // ports accept every response
  a_rrsp_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rrsp_ready == '1);

  a_wrsp_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) wrsp_ready == '1);

  // request streams
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[s] && !req_ready[s] |=> req_valid[s] && $stable(
        req[s]
    ));

    a_req_partition :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[s] |-> 32'(req[s].part) < NUM_PARTS);

    // responses are routed by the port field, and the direction picks the stream
    a_req_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[s] |-> req[s].port == PORT_W'(s / 2) && !req[s].internal);

    a_req_direction :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[s] |-> (req[s].kind == REQ_READ) == (s % 2 == 0));

    // the lanes carry no strobes or data for reads
    if (s % 2 == 0) begin : g_read
      a_read_no_body :
      assert property (@(posedge clk) disable iff (!rst_n)
          req_valid[s] |-> req[s].strb == '0 && req[s].data == '0);
    end
  end

  // a buffered request is taken by one partition, and only while it is held
  for (genvar s = 0; s < STREAMS; s++) begin : g_head
    logic [NUM_PARTS-1:0] taken;

    always_comb begin
      for (int k = 0; k < NUM_PARTS; k++) begin
        taken[k] = part_pop[k][s];
      end
    end

    a_head_one_partition :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken));

    a_head_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) head_pop[s] |-> head_valid[s]);
  end

  // port side
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_rsv_rd_partition :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsv_rd_valid[p] |-> 32'(rsv_rd_part[p]) < NUM_PARTS);

    // the reserved lanes carry no granule mask or data for reads
    a_rsv_rd_no_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsv_rd_valid[p] |-> !rsv_rd_req[p].write && rsv_rd_req[p].gmask == '0
        && rsv_rd_req[p].data == '0);

    a_rsv_wr_partition :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsv_wr_valid[p] |-> 32'(rsv_wr_part[p]) < NUM_PARTS);

    // one reserved return per port and cycle, delivered two cycles later
    logic [SP_LANES-1:0] ret_hit;

    always_comb begin
      for (int l = 0; l < SP_LANES; l++) begin
        ret_hit[l] = rsv_src_valid[l] && (rsv_src[l].port == PORT_W'(p));
      end
    end

    a_one_return_per_port :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ret_hit));

    logic [RET_STAGES-1:0] ret_seen;

    always_ff @(posedge clk) begin
      if (!rst_n) ret_seen <= '0;
      else ret_seen <= {ret_seen[RET_STAGES-2:0], ret_hit != '0};
    end

    a_return_latency :
    assert property (@(posedge clk) disable iff (!rst_n) rsv_ret_valid[p] == ret_seen[RET_STAGES-1]);
  end

  // lane outputs hold under backpressure
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_lane_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[l] && !lane_ready[l] |=> lane_valid[l] && $stable(
        lane_req[l]
    ));
  end

  // every request leaves on the lane of its quadrant, or of its channel in dram space
  for (genvar l = 0; l < SP_LANES; l++) begin : g_sp_target
    localparam logic [PART_W-1:0] LANE_PART = PART_W'(l / QUADS);
    localparam logic [QUAD_W-1:0] LANE_QUAD = QUAD_W'(l % QUADS);

    a_sp_lane_target :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[l] |-> !lane_req[l].dram && lane_req[l].part == LANE_PART
        && lane_req[l].quad == LANE_QUAD);
  end

  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_dram_target
    localparam logic [PART_W-1:0] CHAN_PART = PART_W'(c / SLICES);
    localparam logic [SLICE_W-1:0] CHAN_SLICE = SLICE_W'(c % SLICES);

    a_dram_lane_target :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[SP_LANES+c] |-> lane_req[SP_LANES+c].dram
        && lane_req[SP_LANES+c].part == CHAN_PART && lane_req[SP_LANES+c].slice == CHAN_SLICE);

    c_dram_lane_stalled :
    cover property (@(posedge clk) disable iff (!rst_n)
        lane_valid[SP_LANES+c] && !lane_ready[SP_LANES+c]);
  end

  // response sources: popped only when valid, held until popped, addressed to a port
  for (genvar s = 0; s < LANES; s++) begin : g_src
    a_rrsp_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) src_rrsp_ready[s] |-> src_rrsp_valid[s]);

    a_wrsp_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) src_wrsp_ready[s] |-> src_wrsp_valid[s]);

    a_rrsp_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        src_rrsp_valid[s] && !src_rrsp_ready[s] |=> src_rrsp_valid[s] && $stable(
        src_rrsp[s]
    ));

    a_wrsp_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        src_wrsp_valid[s] && !src_wrsp_ready[s] |=> src_wrsp_valid[s] && $stable(
        src_wrsp[s]
    ));

    a_rrsp_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        src_rrsp_valid[s] |-> 32'(src_rrsp[s].port) < NUM_PORTS);

    a_wrsp_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        src_wrsp_valid[s] |-> 32'(src_wrsp[s].port) < NUM_PORTS);
  end

  // one reserved request per lane and cycle, delivered one cycle later
  for (genvar l = 0; l < SP_LANES; l++) begin : g_rsv_lane
    localparam logic [PART_W-1:0] LANE_PART = PART_W'(l / QUADS);
    localparam logic [QUAD_W-1:0] LANE_QUAD = QUAD_W'(l % QUADS);

    logic [2*NUM_PORTS-1:0] hit;

    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        hit[2*p] = rsv_rd_valid[p] && (rsv_rd_part[p] == LANE_PART)
            && (rsv_rd_quad[p] == LANE_QUAD);
        hit[2*p+1] = rsv_wr_valid[p] && (rsv_wr_part[p] == LANE_PART)
            && (rsv_wr_quad[p] == LANE_QUAD);
      end
    end

    a_one_request_per_lane :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit));

    logic hit_seen;

    always_ff @(posedge clk) begin
      if (!rst_n) hit_seen <= 1'b0;
      else hit_seen <= hit != '0;
    end

    a_lane_latency :
    assert property (@(posedge clk) disable iff (!rst_n) rsv_lane_valid[l] == hit_seen);
  end

  // fault-injection tests raise the lockstep errors on purpose
  bit faults_expected;

  initial faults_expected = $test$plusargs("glg_faults");

  // A self-test of a bit of a crossbar vector is reported in its group three cycles after the
  // request reaches the crossbar. An index beyond the vector inverts nothing.
  localparam int TEST_REPORT_DELAY = 3;
  localparam int XREQ_VECTOR_W = 24 * NUM_PARTS * NUM_PORTS;
  localparam int RSP_VECTOR_W = 12 * NUM_PARTS * NUM_PORTS;

  logic [SAFE_XBAR_GROUPS-1:0] test_hit;
  logic [TEST_REPORT_DELAY-1:0][SAFE_XBAR_GROUPS-1:0] test_due;

  for (genvar g = 0; g < SAFE_XBAR_GROUPS; g++) begin : g_test
    assign test_hit[g] = safe_test_hit(
        test, SAFE_TEST_COMPARE, safe_group_e'(int'(SAFE_XREQ) + g), '0
    ) && 32'(test.index) < (g == 0 ? XREQ_VECTOR_W : RSP_VECTOR_W);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_due <= '0;
    end else begin
      test_due <= {test_due[TEST_REPORT_DELAY-2:0], test_hit};
    end
  end

  a_no_lockstep_error :
  assert property (@(posedge clk) disable iff (!rst_n || faults_expected)
      (xbar_error & ~test_due[TEST_REPORT_DELAY-1]) == '0);

  c_lockstep_error :
  cover property (@(posedge clk) disable iff (!rst_n) xbar_error != '0);

endmodule

bind glg_xbar glg_xbar_chk u_xbar_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req(req),
    .rrsp_ready(rrsp_ready),
    .wrsp_ready(wrsp_ready),
    .rsv_rd_valid(rsv_rd_valid),
    .rsv_rd_req(rsv_rd_req),
    .rsv_rd_part(rsv_rd_part),
    .rsv_rd_quad(rsv_rd_quad),
    .rsv_wr_valid(rsv_wr_valid),
    .rsv_wr_part(rsv_wr_part),
    .rsv_wr_quad(rsv_wr_quad),
    .rsv_ret_valid(rsv_ret_valid),
    .lane_valid(lane_valid),
    .lane_ready(lane_ready),
    .lane_req(lane_req),
    .src_rrsp_valid(src_rrsp_valid),
    .src_rrsp_ready(src_rrsp_ready),
    .src_rrsp(src_rrsp),
    .src_wrsp_valid(src_wrsp_valid),
    .src_wrsp_ready(src_wrsp_ready),
    .src_wrsp(src_wrsp),
    .rsv_lane_valid(rsv_lane_valid),
    .rsv_src_valid(rsv_src_valid),
    .rsv_src(rsv_src),
    .test(test),
    .xbar_error(xbar_error),
    .head_valid(u_req.head_valid),
    .head_pop(u_req.head_pop),
    .part_pop(u_req.part_pop)
);
