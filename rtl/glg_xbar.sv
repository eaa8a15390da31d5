module glg_xbar
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // port side
    glg_sreq_if.dst port_rd_req[NUM_PORTS],
    glg_sreq_if.dst port_wr_req[NUM_PORTS],
    glg_rrsp_if.src port_rrsp[NUM_PORTS],
    glg_wrsp_if.src port_wrsp[NUM_PORTS],
    glg_rsv_port_if.dst port_rsv_rd[NUM_PORTS],
    glg_rsv_port_if.dst port_rsv_wr[NUM_PORTS],
    glg_rsv_rsp_if.src port_rsv_rsp[NUM_PORTS],

    // partition side, quadrant q of partition k at index k * QUADS + q, and slice s of
    // partition k at channel k * SLICES + s
    glg_sreq_if.src sp_lane[NUM_PARTS*QUADS],
    glg_sreq_if.src dram_lane[NUM_CHANS],
    glg_rrsp_if.dst sp_rrsp[NUM_PARTS*QUADS],
    glg_wrsp_if.dst sp_wrsp[NUM_PARTS*QUADS],
    glg_rrsp_if.dst dram_rrsp[NUM_CHANS],
    glg_wrsp_if.dst dram_wrsp[NUM_CHANS],
    input logic [NUM_CHANS-1:0][NUM_PORTS-1:0] dram_rd_hold,
    glg_rsv_lane_if.src rsv_lane[NUM_PARTS*QUADS],
    glg_rsv_rsp_if.dst rsv_rsp[NUM_PARTS*QUADS],

    // grant broadcast
    input grant_t [NUM_PARTS-1:0] part_grant,
    input logic [NUM_PARTS-1:0][NUM_PORTS-1:0] part_owns,
    output grant_t [NUM_PARTS-1:0] port_grant,
    output logic [NUM_PARTS-1:0][NUM_PORTS-1:0] port_owns,

    // lockstep arbiter copies
    input safe_test_t test,
    output logic [SAFE_XBAR_GROUPS-1:0] xbar_error
);

  // scratchpad lanes first, then one dram lane per channel
  localparam int SP_LANES = NUM_PARTS * QUADS;
  localparam int LANES = SP_LANES + NUM_CHANS;

  // read stream of port p at 2p, write stream at 2p + 1
  localparam int STREAMS = 2 * NUM_PORTS;

  // port side, flattened
  logic [STREAMS-1:0] req_valid;
  logic [STREAMS-1:0] req_ready;
  sreq_t [STREAMS-1:0] req;
  logic [NUM_PORTS-1:0] rrsp_valid;
  logic [NUM_PORTS-1:0] rrsp_ready;
  rrsp_t [NUM_PORTS-1:0] rrsp;
  logic [NUM_PORTS-1:0] wrsp_valid;
  logic [NUM_PORTS-1:0] wrsp_ready;
  wrsp_t [NUM_PORTS-1:0] wrsp;
  logic [NUM_PORTS-1:0] rsv_rd_valid;
  logic [NUM_PORTS-1:0][PART_W-1:0] rsv_rd_part;
  logic [NUM_PORTS-1:0][QUAD_W-1:0] rsv_rd_quad;
  rsv_req_t [NUM_PORTS-1:0] rsv_rd_req;
  logic [NUM_PORTS-1:0] rsv_wr_valid;
  logic [NUM_PORTS-1:0][PART_W-1:0] rsv_wr_part;
  logic [NUM_PORTS-1:0][QUAD_W-1:0] rsv_wr_quad;
  rsv_req_t [NUM_PORTS-1:0] rsv_wr_req;
  logic [NUM_PORTS-1:0] rsv_ret_valid;
  rsv_rsp_t [NUM_PORTS-1:0] rsv_ret;

  logic [NUM_PORTS-1:0] port_rd_valid;
  logic [NUM_PORTS-1:0] port_rd_ready;
  logic [NUM_PORTS-1:0] port_wr_valid;
  logic [NUM_PORTS-1:0] port_wr_ready;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_rd_valid[p] = port_rd_req[p].valid;
    assign port_wr_valid[p] = port_wr_req[p].valid;
    assign req_ready[2*p] = port_rd_ready[p];
    assign req_ready[2*p+1] = port_wr_ready[p];
    assign req_valid[2*p] = port_rd_req[p].valid;
    assign req[2*p] = port_rd_req[p].req;
    assign port_rd_req[p].ready = req_ready[2*p];
    assign req_valid[2*p+1] = port_wr_req[p].valid;
    assign req[2*p+1] = port_wr_req[p].req;
    assign port_wr_req[p].ready = req_ready[2*p+1];

    assign port_rrsp[p].valid = rrsp_valid[p];
    assign port_rrsp[p].rsp = rrsp[p];
    assign rrsp_ready[p] = port_rrsp[p].ready;
    assign port_wrsp[p].valid = wrsp_valid[p];
    assign port_wrsp[p].rsp = wrsp[p];
    assign wrsp_ready[p] = port_wrsp[p].ready;

    assign rsv_rd_valid[p] = port_rsv_rd[p].valid;
    assign rsv_rd_part[p] = port_rsv_rd[p].part;
    assign rsv_rd_quad[p] = port_rsv_rd[p].quad;
    assign rsv_rd_req[p] = port_rsv_rd[p].req;
    assign rsv_wr_valid[p] = port_rsv_wr[p].valid;
    assign rsv_wr_part[p] = port_rsv_wr[p].part;
    assign rsv_wr_quad[p] = port_rsv_wr[p].quad;
    assign rsv_wr_req[p] = port_rsv_wr[p].req;

    assign port_rsv_rsp[p].valid = rsv_ret_valid[p];
    assign port_rsv_rsp[p].rsp = rsv_ret[p];
  end

  // partition side, flattened
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_ready;
  sreq_t [LANES-1:0] lane_req;
  logic [LANES-1:0] src_rrsp_valid;
  logic [LANES-1:0] src_rrsp_ready;
  rrsp_t [LANES-1:0] src_rrsp;
  logic [LANES-1:0][PORT_W-1:0] src_rrsp_port;
  logic [LANES-1:0] src_wrsp_valid;
  logic [LANES-1:0] src_wrsp_ready;
  wrsp_t [LANES-1:0] src_wrsp;
  logic [LANES-1:0][PORT_W-1:0] src_wrsp_port;
  logic [SP_LANES-1:0] rsv_lane_valid;
  rsv_req_t [SP_LANES-1:0] rsv_lane_req;
  logic [SP_LANES-1:0] rsv_src_valid;
  rsv_rsp_t [SP_LANES-1:0] rsv_src;

  for (genvar l = 0; l < SP_LANES; l++) begin : g_sp
    assign sp_lane[l].valid = lane_valid[l];
    assign sp_lane[l].req = lane_req[l];
    assign lane_ready[l] = sp_lane[l].ready;

    assign src_rrsp_valid[l] = sp_rrsp[l].valid;
    assign src_rrsp[l] = sp_rrsp[l].rsp;
    assign sp_rrsp[l].ready = src_rrsp_ready[l];
    assign src_wrsp_valid[l] = sp_wrsp[l].valid;
    assign src_wrsp[l] = sp_wrsp[l].rsp;
    assign sp_wrsp[l].ready = src_wrsp_ready[l];

    assign rsv_lane[l].valid = rsv_lane_valid[l];
    assign rsv_lane[l].req = rsv_lane_req[l];
    assign rsv_src_valid[l] = rsv_rsp[l].valid;
    assign rsv_src[l] = rsv_rsp[l].rsp;
  end

  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_dram
    assign dram_lane[c].valid = lane_valid[SP_LANES+c];
    assign dram_lane[c].req = lane_req[SP_LANES+c];
    assign lane_ready[SP_LANES+c] = dram_lane[c].ready;

    assign src_rrsp_valid[SP_LANES+c] = dram_rrsp[c].valid;
    assign src_rrsp[SP_LANES+c] = dram_rrsp[c].rsp;
    assign dram_rrsp[c].ready = src_rrsp_ready[SP_LANES+c];
    assign src_wrsp_valid[SP_LANES+c] = dram_wrsp[c].valid;
    assign src_wrsp[SP_LANES+c] = dram_wrsp[c].rsp;
    assign dram_wrsp[c].ready = src_wrsp_ready[SP_LANES+c];
  end

  for (genvar s = 0; s < LANES; s++) begin : g_src
    assign src_rrsp_port[s] = src_rrsp[s].port;
    assign src_wrsp_port[s] = src_wrsp[s].port;
  end

  // best-effort requests, of which only the write streams feed the body select because
  // a read carries no strobes or data (strb and data are the low fields of sreq_t)
  localparam int BODY_W = STRB_W + DATA_W;
  localparam int HEAD_W = $bits(sreq_t) - BODY_W;

  // lane within the partition, the dram lanes of the slices after the quadrants
  localparam int PART_LANE_W = $clog2(PART_LANES);
  localparam logic [PART_LANE_W-1:0] DRAM_LANE = PART_LANE_W'(QUADS);

  logic [NUM_PORTS-1:0][PART_W-1:0] rd_part;
  logic [NUM_PORTS-1:0][PART_LANE_W-1:0] rd_lane;
  logic [NUM_PORTS-1:0][HEAD_W-1:0] rd_head;
  logic [NUM_PORTS-1:0][PART_W-1:0] wr_part;
  logic [NUM_PORTS-1:0][PART_LANE_W-1:0] wr_lane;
  logic [NUM_PORTS-1:0][HEAD_W-1:0] wr_head;
  logic [NUM_PORTS-1:0][BODY_W-1:0] wr_body;
  logic [NUM_PARTS-1:0][PART_LANES-1:0] part_valid;
  logic [NUM_PARTS-1:0][PART_LANES-1:0] part_ready;
  logic [NUM_PARTS-1:0][PART_LANES-1:0][HEAD_W-1:0] part_head;
  logic [NUM_PARTS-1:0][PART_LANES-1:0][BODY_W-1:0] part_body;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_split
    assign rd_part[p] = req[2*p].part;
    assign rd_lane[p] = req[2*p].dram ? DRAM_LANE + PART_LANE_W'(req[2*p].slice) :
        PART_LANE_W'(req[2*p].quad);
    assign rd_head[p] = HEAD_W'(req[2*p] >> BODY_W);
    assign wr_part[p] = req[2*p+1].part;
    assign wr_lane[p] = req[2*p+1].dram ? DRAM_LANE + PART_LANE_W'(req[2*p+1].slice) :
        PART_LANE_W'(req[2*p+1].quad);
    assign wr_head[p] = HEAD_W'(req[2*p+1] >> BODY_W);
    assign wr_body[p] = {req[2*p+1].strb, req[2*p+1].data};
  end

  for (genvar k = 0; k < NUM_PARTS; k++) begin : g_join
    for (genvar q = 0; q < QUADS; q++) begin : g_quad
      assign lane_valid[k*QUADS+q] = part_valid[k][q];
      assign lane_req[k*QUADS+q] = {part_head[k][q], part_body[k][q]};
      assign part_ready[k][q] = lane_ready[k*QUADS+q];
    end

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      assign lane_valid[SP_LANES+k*SLICES+s] = part_valid[k][QUADS+s];
      assign lane_req[SP_LANES+k*SLICES+s] = {part_head[k][QUADS+s], part_body[k][QUADS+s]};
      assign part_ready[k][QUADS+s] = lane_ready[SP_LANES+k*SLICES+s];
    end
  end

  // self-test, registered on entry
  /* verilator lint_off UNUSEDSIGNAL */
  // crossbar groups have no partition or quadrant
  safe_test_t test_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SAFE_XBAR_GROUPS-1:0] inject;
  logic [SAFE_XBAR_GROUPS-1:0] mismatch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_q <= '0;
    end else begin
      test_q <= test;
    end
  end

  for (genvar g = 0; g < SAFE_XBAR_GROUPS; g++) begin : g_inject
    assign inject[g] = safe_test_hit(
        test_q, SAFE_TEST_COMPARE, safe_group_e'(int'(SAFE_XREQ) + g), '0
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xbar_error <= '0;
    end else begin
      xbar_error <= mismatch;
    end
  end

  glg_xbar_req #(
      .PORTS (NUM_PORTS),
      .PARTS (NUM_PARTS),
      .HEAD_W(HEAD_W),
      .BODY_W(BODY_W)
  ) u_req (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(port_rd_valid),
      .rd_ready(port_rd_ready),
      .rd_part(rd_part),
      .rd_lane(rd_lane),
      .rd_head(rd_head),
      .wr_valid(port_wr_valid),
      .wr_ready(port_wr_ready),
      .wr_part(wr_part),
      .wr_lane(wr_lane),
      .wr_head(wr_head),
      .wr_body(wr_body),
      .out_valid(part_valid),
      .out_ready(part_ready),
      .out_head(part_head),
      .out_body(part_body),
      .rd_hold(dram_rd_hold),
      .inject(inject[0]),
      .inject_index(test_q.index),
      .mismatch(mismatch[0])
  );

  // read and write responses
  glg_xbar_rsp #(
      .SRCS (LANES),
      .PORTS(NUM_PORTS),
      .WIDTH($bits(rrsp_t))
  ) u_rrsp (
      .clk(clk),
      .rst_n(rst_n),
      .src_valid(src_rrsp_valid),
      .src_ready(src_rrsp_ready),
      .src_port(src_rrsp_port),
      .src_data(src_rrsp),
      .out_valid(rrsp_valid),
      .out_data(rrsp),
      .inject(inject[1]),
      .inject_index(test_q.index),
      .mismatch(mismatch[1])
  );

  glg_xbar_rsp #(
      .SRCS (LANES),
      .PORTS(NUM_PORTS),
      .WIDTH($bits(wrsp_t))
  ) u_wrsp (
      .clk(clk),
      .rst_n(rst_n),
      .src_valid(src_wrsp_valid),
      .src_ready(src_wrsp_ready),
      .src_port(src_wrsp_port),
      .src_data(src_wrsp),
      .out_valid(wrsp_valid),
      .out_data(wrsp),
      .inject(inject[2]),
      .inject_index(test_q.index),
      .mismatch(mismatch[2])
  );

  // reserved lanes and return pipes
  glg_xbar_rsv #(
      .PORTS(NUM_PORTS),
      .LANES(SP_LANES)
  ) u_rsv (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(rsv_rd_valid),
      .rd_part(rsv_rd_part),
      .rd_quad(rsv_rd_quad),
      .rd_req(rsv_rd_req),
      .wr_valid(rsv_wr_valid),
      .wr_part(rsv_wr_part),
      .wr_quad(rsv_wr_quad),
      .wr_req(rsv_wr_req),
      .lane_valid(rsv_lane_valid),
      .lane_req(rsv_lane_req),
      .ret_valid(rsv_src_valid),
      .ret_rsp(rsv_src),
      .port_valid(rsv_ret_valid),
      .port_rsp(rsv_ret)
  );

  // ports always accept responses, which the checker asserts
  logic unused_ready;
  assign unused_ready = ^{rrsp_ready, wrsp_ready};

  // grant broadcast
  grant_t [GRANT_PIPE-1:0][NUM_PARTS-1:0] grant_pipe;
  logic [GRANT_PIPE-1:0][NUM_PARTS-1:0][NUM_PORTS-1:0] owns_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_pipe <= '0;
      owns_pipe  <= '0;
    end else begin
      grant_pipe[0] <= part_grant;
      owns_pipe[0]  <= part_owns;
      for (int i = 1; i < GRANT_PIPE; i++) begin
        grant_pipe[i] <= grant_pipe[i-1];
        owns_pipe[i]  <= owns_pipe[i-1];
      end
    end
  end

  assign port_grant = grant_pipe[GRANT_PIPE-1];
  assign port_owns  = owns_pipe[GRANT_PIPE-1];

endmodule
