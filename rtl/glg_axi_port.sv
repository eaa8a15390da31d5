module glg_axi_port
  import glg_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // write address
    input logic awvalid,
    output logic awready,
    input logic [ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [AWUSER_W-1:0] awuser,

    // write data
    input logic wvalid,
    output logic wready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,
    input logic wlast,

    // write response
    output logic bvalid,
    input logic bready,
    output logic [ID_W-1:0] bid,
    output logic [1:0] bresp,
    output logic [BUSER_W-1:0] buser,

    // read address
    input logic arvalid,
    output logic arready,
    input logic [ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic [3:0] arcache,

    // read data
    output logic rvalid,
    input logic rready,
    output logic [ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,
    output logic [RUSER_W-1:0] ruser,

    // modes, grants and readiness
    glg_cfg_if.unit cfg,
    input grant_t [NUM_PARTS-1:0] grant,
    input logic [NUM_PARTS-1:0] owns_any,
    input logic init_done,

    // best-effort sectors
    glg_sreq_if.src req,
    glg_rrsp_if.dst rrsp,
    glg_wrsp_if.dst wrsp,

    // reserved sectors
    glg_rsv_port_if.src rsv_rd,
    glg_rsv_port_if.src rsv_wr,
    glg_rsv_rsp_if.dst rsv_rsp,

    // status
    output event_t evt,
    output logic [5:0] rd_bytes,
    output logic [5:0] wr_bytes
);
endmodule
