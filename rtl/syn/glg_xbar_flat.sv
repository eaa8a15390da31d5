module glg_xbar_flat
  import glg_pkg::*;
#(
    localparam int LANES = NUM_PARTS * QUADS
) (
    input logic clk,
    input logic rst_n,

    // port side
    input logic [NUM_PORTS-1:0] port_rd_valid,
    output logic [NUM_PORTS-1:0] port_rd_ready,
    input sreq_t [NUM_PORTS-1:0] port_rd_req,
    input logic [NUM_PORTS-1:0] port_wr_valid,
    output logic [NUM_PORTS-1:0] port_wr_ready,
    input sreq_t [NUM_PORTS-1:0] port_wr_req,
    output logic [NUM_PORTS-1:0] port_rrsp_valid,
    input logic [NUM_PORTS-1:0] port_rrsp_ready,
    output rrsp_t [NUM_PORTS-1:0] port_rrsp,
    output logic [NUM_PORTS-1:0] port_wrsp_valid,
    input logic [NUM_PORTS-1:0] port_wrsp_ready,
    output wrsp_t [NUM_PORTS-1:0] port_wrsp,
    input logic [NUM_PORTS-1:0] port_rsv_rd_valid,
    input logic [NUM_PORTS-1:0][PART_W-1:0] port_rsv_rd_part,
    input logic [NUM_PORTS-1:0][QUAD_W-1:0] port_rsv_rd_quad,
    input rsv_req_t [NUM_PORTS-1:0] port_rsv_rd_req,
    input logic [NUM_PORTS-1:0] port_rsv_wr_valid,
    input logic [NUM_PORTS-1:0][PART_W-1:0] port_rsv_wr_part,
    input logic [NUM_PORTS-1:0][QUAD_W-1:0] port_rsv_wr_quad,
    input rsv_req_t [NUM_PORTS-1:0] port_rsv_wr_req,
    output logic [NUM_PORTS-1:0] port_rsv_rsp_valid,
    output rsv_rsp_t [NUM_PORTS-1:0] port_rsv_rsp,

    // partition side
    output logic [LANES-1:0] sp_lane_valid,
    input logic [LANES-1:0] sp_lane_ready,
    output sreq_t [LANES-1:0] sp_lane_req,
    output logic [NUM_CHANS-1:0] dram_lane_valid,
    input logic [NUM_CHANS-1:0] dram_lane_ready,
    output sreq_t [NUM_CHANS-1:0] dram_lane_req,
    input logic [LANES-1:0] sp_rrsp_valid,
    output logic [LANES-1:0] sp_rrsp_ready,
    input rrsp_t [LANES-1:0] sp_rrsp,
    input logic [LANES-1:0] sp_wrsp_valid,
    output logic [LANES-1:0] sp_wrsp_ready,
    input wrsp_t [LANES-1:0] sp_wrsp,
    input logic [NUM_CHANS-1:0] dram_rrsp_valid,
    output logic [NUM_CHANS-1:0] dram_rrsp_ready,
    input rrsp_t [NUM_CHANS-1:0] dram_rrsp,
    input logic [NUM_CHANS-1:0] dram_wrsp_valid,
    output logic [NUM_CHANS-1:0] dram_wrsp_ready,
    input wrsp_t [NUM_CHANS-1:0] dram_wrsp,
    input logic [NUM_CHANS-1:0][NUM_PORTS-1:0] dram_rd_hold,
    output logic [LANES-1:0] rsv_lane_valid,
    output rsv_req_t [LANES-1:0] rsv_lane_req,
    input logic [LANES-1:0] rsv_rsp_valid,
    input rsv_rsp_t [LANES-1:0] rsv_rsp,

    // grant broadcast
    input grant_t [NUM_PARTS-1:0] part_grant,
    input logic [NUM_PARTS-1:0][NUM_PORTS-1:0] part_owns,
    output grant_t [NUM_PARTS-1:0] port_grant,
    output logic [NUM_PARTS-1:0][NUM_PORTS-1:0] port_owns,

    // lockstep self-test and errors
    input safe_test_t test,
    output logic [SAFE_XBAR_GROUPS-1:0] xbar_error
);

  glg_sreq_if p_rd[NUM_PORTS] ();
  glg_sreq_if p_wr[NUM_PORTS] ();
  glg_rrsp_if p_rrsp[NUM_PORTS] ();
  glg_wrsp_if p_wrsp[NUM_PORTS] ();
  glg_rsv_port_if p_rsv_rd[NUM_PORTS] ();
  glg_rsv_port_if p_rsv_wr[NUM_PORTS] ();
  glg_rsv_rsp_if p_rsv_rsp[NUM_PORTS] ();
  glg_sreq_if s_lane[LANES] ();
  glg_sreq_if d_lane[NUM_CHANS] ();
  glg_rrsp_if s_rrsp[LANES] ();
  glg_wrsp_if s_wrsp[LANES] ();
  glg_rrsp_if d_rrsp[NUM_CHANS] ();
  glg_wrsp_if d_wrsp[NUM_CHANS] ();
  glg_rsv_lane_if r_lane[LANES] ();
  glg_rsv_rsp_if r_rsp[LANES] ();

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign p_rd[p].valid = port_rd_valid[p];
    assign p_rd[p].req = port_rd_req[p];
    assign port_rd_ready[p] = p_rd[p].ready;
    assign p_wr[p].valid = port_wr_valid[p];
    assign p_wr[p].req = port_wr_req[p];
    assign port_wr_ready[p] = p_wr[p].ready;
    assign port_rrsp_valid[p] = p_rrsp[p].valid;
    assign port_rrsp[p] = p_rrsp[p].rsp;
    assign p_rrsp[p].ready = port_rrsp_ready[p];
    assign port_wrsp_valid[p] = p_wrsp[p].valid;
    assign port_wrsp[p] = p_wrsp[p].rsp;
    assign p_wrsp[p].ready = port_wrsp_ready[p];
    assign p_rsv_rd[p].valid = port_rsv_rd_valid[p];
    assign p_rsv_rd[p].part = port_rsv_rd_part[p];
    assign p_rsv_rd[p].quad = port_rsv_rd_quad[p];
    assign p_rsv_rd[p].req = port_rsv_rd_req[p];
    assign p_rsv_wr[p].valid = port_rsv_wr_valid[p];
    assign p_rsv_wr[p].part = port_rsv_wr_part[p];
    assign p_rsv_wr[p].quad = port_rsv_wr_quad[p];
    assign p_rsv_wr[p].req = port_rsv_wr_req[p];
    assign port_rsv_rsp_valid[p] = p_rsv_rsp[p].valid;
    assign port_rsv_rsp[p] = p_rsv_rsp[p].rsp;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign sp_lane_valid[l] = s_lane[l].valid;
    assign sp_lane_req[l] = s_lane[l].req;
    assign s_lane[l].ready = sp_lane_ready[l];
    assign s_rrsp[l].valid = sp_rrsp_valid[l];
    assign s_rrsp[l].rsp = sp_rrsp[l];
    assign sp_rrsp_ready[l] = s_rrsp[l].ready;
    assign s_wrsp[l].valid = sp_wrsp_valid[l];
    assign s_wrsp[l].rsp = sp_wrsp[l];
    assign sp_wrsp_ready[l] = s_wrsp[l].ready;
    assign rsv_lane_valid[l] = r_lane[l].valid;
    assign rsv_lane_req[l] = r_lane[l].req;
    assign r_rsp[l].valid = rsv_rsp_valid[l];
    assign r_rsp[l].rsp = rsv_rsp[l];
  end

  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_chan
    assign dram_lane_valid[c] = d_lane[c].valid;
    assign dram_lane_req[c] = d_lane[c].req;
    assign d_lane[c].ready = dram_lane_ready[c];
    assign d_rrsp[c].valid = dram_rrsp_valid[c];
    assign d_rrsp[c].rsp = dram_rrsp[c];
    assign dram_rrsp_ready[c] = d_rrsp[c].ready;
    assign d_wrsp[c].valid = dram_wrsp_valid[c];
    assign d_wrsp[c].rsp = dram_wrsp[c];
    assign dram_wrsp_ready[c] = d_wrsp[c].ready;
  end

  glg_xbar u_xbar (
      .clk         (clk),
      .rst_n       (rst_n),
      .port_rd_req (p_rd),
      .port_wr_req (p_wr),
      .port_rrsp   (p_rrsp),
      .port_wrsp   (p_wrsp),
      .port_rsv_rd (p_rsv_rd),
      .port_rsv_wr (p_rsv_wr),
      .port_rsv_rsp(p_rsv_rsp),
      .sp_lane     (s_lane),
      .dram_lane   (d_lane),
      .sp_rrsp     (s_rrsp),
      .sp_wrsp     (s_wrsp),
      .dram_rrsp   (d_rrsp),
      .dram_wrsp   (d_wrsp),
      .dram_rd_hold(dram_rd_hold),
      .rsv_lane    (r_lane),
      .rsv_rsp     (r_rsp),
      .part_grant  (part_grant),
      .part_owns   (part_owns),
      .port_grant  (port_grant),
      .port_owns   (port_owns),
      .test        (test),
      .xbar_error  (xbar_error)
  );

endmodule
