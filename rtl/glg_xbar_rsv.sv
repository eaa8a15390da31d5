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

  // A read passes only its head fields to the partition parts, because its granule mask and
  // data are zero and would only add pins.
  logic [PORTS-1:0] rd_write;
  logic [PORTS-1:0][PORT_W-1:0] rd_port;
  logic [PORTS-1:0][ROW_W-1:0] rd_row;

  for (genvar p = 0; p < PORTS; p++) begin : g_rd
    assign rd_write[p] = rd_req[p].write;
    assign rd_port[p]  = rd_req[p].port;
    assign rd_row[p]   = rd_req[p].row;
  end

  // request lanes, one part per partition
  for (genvar k = 0; k < LANES / QUADS; k++) begin : g_part
    glg_xbar_rsv_req #(
        .PORTS(PORTS),
        .PART (k)
    ) u_req (
        .clk(clk),
        .rst_n(rst_n),
        .rd_valid(rd_valid),
        .rd_part(rd_part),
        .rd_quad(rd_quad),
        .rd_write(rd_write),
        .rd_port(rd_port),
        .rd_row(rd_row),
        .wr_valid(wr_valid),
        .wr_part(wr_part),
        .wr_quad(wr_quad),
        .wr_req(wr_req),
        .lane_valid(lane_valid[k*QUADS+:QUADS]),
        .lane_req(lane_req[k*QUADS+:QUADS])
    );
  end

  // return pipes
  glg_xbar_rsv_ret #(
      .PORTS(PORTS),
      .LANES(LANES)
  ) u_ret (
      .clk(clk),
      .rst_n(rst_n),
      .ret_valid(ret_valid),
      .ret_rsp(ret_rsp),
      .port_valid(port_valid),
      .port_rsp(port_rsp)
  );

endmodule
