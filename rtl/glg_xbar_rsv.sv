module glg_xbar_rsv
  import glg_pkg::*;
#(
    parameter int PORTS = NUM_PORTS,
    parameter int LANES = NUM_PARTS * QUADS
) (
    input logic clk,
    input logic rst_n,

    // reserved reads and writes of every port, for bank cycle now + 2
    input logic [PORTS-1:0] rd_valid,
    input logic [PORTS-1:0][PART_W-1:0] rd_part,
    input logic [PORTS-1:0][QUAD_W-1:0] rd_quad,
    /* verilator lint_off UNUSEDSIGNAL */
    // the granule mask and data of a read are zero, which the checker asserts
    input rsv_req_t [PORTS-1:0] rd_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [PORTS-1:0] wr_valid,
    input logic [PORTS-1:0][PART_W-1:0] wr_part,
    input logic [PORTS-1:0][QUAD_W-1:0] wr_quad,
    input rsv_req_t [PORTS-1:0] wr_req,

    // reserved lanes, one register stage
    output logic [LANES-1:0] lane_valid,
    output rsv_req_t [LANES-1:0] lane_req,

    // reserved returns, two register stages
    input logic [LANES-1:0] ret_valid,
    input rsv_rsp_t [LANES-1:0] ret_rsp,
    output logic [PORTS-1:0] port_valid,
    output rsv_rsp_t [PORTS-1:0] port_rsp
);

  // request lanes, of which only the writes feed the data select because a read
  // carries no granule mask or data
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam logic [PART_W-1:0] LANE_PART = PART_W'(l / QUADS);
    localparam logic [QUAD_W-1:0] LANE_QUAD = QUAD_W'(l % QUADS);

    logic [PORTS-1:0] rd_hit;
    logic [PORTS-1:0] wr_hit;
    rsv_req_t merged;

    always_comb begin
      merged = '0;
      for (int p = 0; p < PORTS; p++) begin
        rd_hit[p] = rd_valid[p] && (rd_part[p] == LANE_PART) && (rd_quad[p] == LANE_QUAD);
        wr_hit[p] = wr_valid[p] && (wr_part[p] == LANE_PART) && (wr_quad[p] == LANE_QUAD);
        if (rd_hit[p]) begin
          merged.write |= rd_req[p].write;
          merged.port |= rd_req[p].port;
          merged.row |= rd_req[p].row;
        end
        merged |= wr_hit[p] ? wr_req[p] : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lane_valid[l] <= 1'b0;
      end else begin
        lane_valid[l] <= (rd_hit != '0) || (wr_hit != '0);
      end
    end

    always_ff @(posedge clk) begin
      lane_req[l] <= merged;
    end
  end

  // return pipe, first stage near the partitions
  logic [LANES-1:0] ret_valid_q;
  rsv_rsp_t [LANES-1:0] ret_rsp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_q <= '0;
    end else begin
      ret_valid_q <= ret_valid;
    end
  end

  always_ff @(posedge clk) begin
    ret_rsp_q <= ret_rsp;
  end

  // second stage, steered to the port named in the return
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [LANES-1:0] hit;
    rsv_rsp_t merged;

    always_comb begin
      merged = '0;
      for (int l = 0; l < LANES; l++) begin
        hit[l] = ret_valid_q[l] && (ret_rsp_q[l].port == PORT_W'(p));
        merged |= hit[l] ? ret_rsp_q[l] : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_valid[p] <= 1'b0;
      end else begin
        port_valid[p] <= hit != '0;
      end
    end

    always_ff @(posedge clk) begin
      port_rsp[p] <= merged;
    end
  end

endmodule
