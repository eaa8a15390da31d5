module tb_xbar
  import glg_pkg::*;
#(
    localparam int SP_LANES = NUM_PARTS * QUADS
) (
    input logic clk,
    input logic rst_n,

    // port side
    input logic [NUM_PORTS-1:0] rd_req_valid,
    output logic [NUM_PORTS-1:0] rd_req_ready,
    input sreq_t [NUM_PORTS-1:0] rd_req,
    input logic [NUM_PORTS-1:0] wr_req_valid,
    output logic [NUM_PORTS-1:0] wr_req_ready,
    input sreq_t [NUM_PORTS-1:0] wr_req,
    output logic [NUM_PORTS-1:0] rrsp_valid,
    output rrsp_t [NUM_PORTS-1:0] rrsp,
    output logic [NUM_PORTS-1:0] wrsp_valid,
    output wrsp_t [NUM_PORTS-1:0] wrsp,
    input logic [NUM_PORTS-1:0] rsv_rd_valid,
    input logic [NUM_PORTS-1:0][PART_W-1:0] rsv_rd_part,
    input logic [NUM_PORTS-1:0][QUAD_W-1:0] rsv_rd_quad,
    input rsv_req_t [NUM_PORTS-1:0] rsv_rd_req,
    input logic [NUM_PORTS-1:0] rsv_wr_valid,
    input logic [NUM_PORTS-1:0][PART_W-1:0] rsv_wr_part,
    input logic [NUM_PORTS-1:0][QUAD_W-1:0] rsv_wr_quad,
    input rsv_req_t [NUM_PORTS-1:0] rsv_wr_req,
    output logic [NUM_PORTS-1:0] rsv_ret_valid,
    output rsv_rsp_t [NUM_PORTS-1:0] rsv_ret,

    // partition side
    output logic [SP_LANES-1:0] sp_valid,
    input logic [SP_LANES-1:0] sp_ready,
    output sreq_t [SP_LANES-1:0] sp_req,
    output logic [NUM_CHANS-1:0] dram_valid,
    input logic [NUM_CHANS-1:0] dram_ready,
    output sreq_t [NUM_CHANS-1:0] dram_req,
    input logic [SP_LANES-1:0] sp_rrsp_valid,
    output logic [SP_LANES-1:0] sp_rrsp_ready,
    input rrsp_t [SP_LANES-1:0] sp_rrsp,
    input logic [SP_LANES-1:0] sp_wrsp_valid,
    output logic [SP_LANES-1:0] sp_wrsp_ready,
    input wrsp_t [SP_LANES-1:0] sp_wrsp,
    input logic [NUM_CHANS-1:0] dram_rrsp_valid,
    output logic [NUM_CHANS-1:0] dram_rrsp_ready,
    input rrsp_t [NUM_CHANS-1:0] dram_rrsp,
    input logic [NUM_CHANS-1:0] dram_wrsp_valid,
    output logic [NUM_CHANS-1:0] dram_wrsp_ready,
    input logic [NUM_CHANS-1:0][NUM_PORTS-1:0] dram_rd_hold,
    input wrsp_t [NUM_CHANS-1:0] dram_wrsp,
    output logic [SP_LANES-1:0] rsv_lane_valid,
    output rsv_req_t [SP_LANES-1:0] rsv_lane_req,
    input logic [SP_LANES-1:0] rsv_rsp_valid,
    input rsv_rsp_t [SP_LANES-1:0] rsv_rsp,

    // grant broadcast
    input grant_t [NUM_PARTS-1:0] part_grant,
    input logic [NUM_PARTS-1:0][NUM_PORTS-1:0] part_owns,
    output grant_t [NUM_PARTS-1:0] port_grant,
    output logic [NUM_PARTS-1:0][NUM_PORTS-1:0] port_owns,

    // lockstep self-test and errors
    input safe_test_t safety_test,
    output logic [SAFE_XBAR_GROUPS-1:0] xbar_error,

    // build size
    output logic [7:0] num_ports,
    output logic [7:0] num_parts
);

  glg_sreq_if port_rd_req_if[NUM_PORTS] ();
  glg_sreq_if port_wr_req_if[NUM_PORTS] ();
  glg_rrsp_if port_rrsp_if[NUM_PORTS] ();
  glg_wrsp_if port_wrsp_if[NUM_PORTS] ();
  glg_rsv_port_if port_rsv_rd_if[NUM_PORTS] ();
  glg_rsv_port_if port_rsv_wr_if[NUM_PORTS] ();
  glg_rsv_rsp_if port_rsv_rsp_if[NUM_PORTS] ();
  glg_sreq_if sp_lane_if[SP_LANES] ();
  glg_sreq_if dram_lane_if[NUM_CHANS] ();
  glg_rrsp_if sp_rrsp_if[SP_LANES] ();
  glg_wrsp_if sp_wrsp_if[SP_LANES] ();
  glg_rrsp_if dram_rrsp_if[NUM_CHANS] ();
  glg_wrsp_if dram_wrsp_if[NUM_CHANS] ();
  glg_rsv_lane_if rsv_lane_if[SP_LANES] ();
  glg_rsv_rsp_if rsv_rsp_if[SP_LANES] ();

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_rd_req_if[p].valid = rd_req_valid[p];
    assign port_rd_req_if[p].req = rd_req[p];
    assign rd_req_ready[p] = port_rd_req_if[p].ready;
    assign port_wr_req_if[p].valid = wr_req_valid[p];
    assign port_wr_req_if[p].req = wr_req[p];
    assign wr_req_ready[p] = port_wr_req_if[p].ready;
    assign rrsp_valid[p] = port_rrsp_if[p].valid;
    assign rrsp[p] = port_rrsp_if[p].rsp;
    assign port_rrsp_if[p].ready = 1'b1;
    assign wrsp_valid[p] = port_wrsp_if[p].valid;
    assign wrsp[p] = port_wrsp_if[p].rsp;
    assign port_wrsp_if[p].ready = 1'b1;
    assign port_rsv_rd_if[p].valid = rsv_rd_valid[p];
    assign port_rsv_rd_if[p].part = rsv_rd_part[p];
    assign port_rsv_rd_if[p].quad = rsv_rd_quad[p];
    assign port_rsv_rd_if[p].req = rsv_rd_req[p];
    assign port_rsv_wr_if[p].valid = rsv_wr_valid[p];
    assign port_rsv_wr_if[p].part = rsv_wr_part[p];
    assign port_rsv_wr_if[p].quad = rsv_wr_quad[p];
    assign port_rsv_wr_if[p].req = rsv_wr_req[p];
    assign rsv_ret_valid[p] = port_rsv_rsp_if[p].valid;
    assign rsv_ret[p] = port_rsv_rsp_if[p].rsp;
  end

  for (genvar l = 0; l < SP_LANES; l++) begin : g_sp
    assign sp_valid[l] = sp_lane_if[l].valid;
    assign sp_req[l] = sp_lane_if[l].req;
    assign sp_lane_if[l].ready = sp_ready[l];
    assign sp_rrsp_if[l].valid = sp_rrsp_valid[l];
    assign sp_rrsp_if[l].rsp = sp_rrsp[l];
    assign sp_rrsp_ready[l] = sp_rrsp_if[l].ready;
    assign sp_wrsp_if[l].valid = sp_wrsp_valid[l];
    assign sp_wrsp_if[l].rsp = sp_wrsp[l];
    assign sp_wrsp_ready[l] = sp_wrsp_if[l].ready;
    assign rsv_lane_valid[l] = rsv_lane_if[l].valid;
    assign rsv_lane_req[l] = rsv_lane_if[l].req;
    assign rsv_rsp_if[l].valid = rsv_rsp_valid[l];
    assign rsv_rsp_if[l].rsp = rsv_rsp[l];
  end

  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_dram
    assign dram_valid[c] = dram_lane_if[c].valid;
    assign dram_req[c] = dram_lane_if[c].req;
    assign dram_lane_if[c].ready = dram_ready[c];
    assign dram_rrsp_if[c].valid = dram_rrsp_valid[c];
    assign dram_rrsp_if[c].rsp = dram_rrsp[c];
    assign dram_rrsp_ready[c] = dram_rrsp_if[c].ready;
    assign dram_wrsp_if[c].valid = dram_wrsp_valid[c];
    assign dram_wrsp_if[c].rsp = dram_wrsp[c];
    assign dram_wrsp_ready[c] = dram_wrsp_if[c].ready;
  end

  glg_xbar u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .port_rd_req(port_rd_req_if),
      .port_wr_req(port_wr_req_if),
      .port_rrsp(port_rrsp_if),
      .port_wrsp(port_wrsp_if),
      .port_rsv_rd(port_rsv_rd_if),
      .port_rsv_wr(port_rsv_wr_if),
      .port_rsv_rsp(port_rsv_rsp_if),
      .sp_lane(sp_lane_if),
      .dram_lane(dram_lane_if),
      .sp_rrsp(sp_rrsp_if),
      .sp_wrsp(sp_wrsp_if),
      .dram_rrsp(dram_rrsp_if),
      .dram_wrsp(dram_wrsp_if),
      .dram_rd_hold(dram_rd_hold),
      .rsv_lane(rsv_lane_if),
      .rsv_rsp(rsv_rsp_if),
      .part_grant(part_grant),
      .part_owns(part_owns),
      .port_grant(port_grant),
      .port_owns(port_owns),
      .test(safety_test),
      .xbar_error(xbar_error)
  );

  assign num_ports = 8'(NUM_PORTS);
  assign num_parts = 8'(NUM_PARTS);

endmodule
