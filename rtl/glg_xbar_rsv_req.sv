module glg_xbar_rsv_req
  import glg_pkg::*;
#(
    parameter int PORTS = NUM_PORTS,
    parameter int PART  = 0
) (
    input logic clk,
    input logic rst_n,

    // reserved reads and writes of every port, for bank cycle now + 2
    input logic [PORTS-1:0] rd_valid,
    input logic [PORTS-1:0][PART_W-1:0] rd_part,
    input logic [PORTS-1:0][QUAD_W-1:0] rd_quad,
    input logic [PORTS-1:0] rd_write,
    input logic [PORTS-1:0][PORT_W-1:0] rd_port,
    input logic [PORTS-1:0][ROW_W-1:0] rd_row,
    input logic [PORTS-1:0] wr_valid,
    input logic [PORTS-1:0][PART_W-1:0] wr_part,
    input logic [PORTS-1:0][QUAD_W-1:0] wr_quad,
    input rsv_req_t [PORTS-1:0] wr_req,

    // the partition's reserved lanes, one register stage
    output logic [QUADS-1:0] lane_valid,
    output rsv_req_t [QUADS-1:0] lane_req
);

  for (genvar q = 0; q < QUADS; q++) begin : g_lane
    localparam logic [PART_W-1:0] LANE_PART = PART_W'(PART);
    localparam logic [QUAD_W-1:0] LANE_QUAD = QUAD_W'(q);

    logic [PORTS-1:0] rd_hit;
    logic [PORTS-1:0] wr_hit;
    rsv_req_t merged;

    always_comb begin
      merged = '0;
      for (int p = 0; p < PORTS; p++) begin
        rd_hit[p] = rd_valid[p] && (rd_part[p] == LANE_PART) && (rd_quad[p] == LANE_QUAD);
        wr_hit[p] = wr_valid[p] && (wr_part[p] == LANE_PART) && (wr_quad[p] == LANE_QUAD);
        if (rd_hit[p]) begin
          merged.write |= rd_write[p];
          merged.port |= rd_port[p];
          merged.row |= rd_row[p];
        end
        merged |= wr_hit[p] ? wr_req[p] : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lane_valid[q] <= 1'b0;
      end else begin
        lane_valid[q] <= (rd_hit != '0) || (wr_hit != '0);
      end
    end

    always_ff @(posedge clk) begin
      lane_req[q] <= merged;
    end
  end

endmodule
