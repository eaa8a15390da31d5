module glg_port_rsv
  import glg_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // write address
    input logic awvalid,
    output logic awready,
    input logic [ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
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

    // read address
    input logic arvalid,
    output logic arready,
    input logic [ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,

    // read data
    output logic rvalid,
    input logic rready,
    output logic [ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,
    output logic [RUSER_W-1:0] ruser,

    // address decode, shared with the best-effort engine
    output logic map_rd_valid,
    output logic [ADDR_W-1:0] map_rd_addr,
    output logic map_rd_epoch,
    input logic map_rd_out_valid,
    input map_t map_rd_out,
    output logic map_wr_valid,
    output logic [ADDR_W-1:0] map_wr_addr,
    output logic map_wr_epoch,
    input logic map_wr_out_valid,
    input map_t map_wr_out,

    // grants and modes
    glg_cfg_if.unit cfg,
    input grant_t [NUM_PARTS-1:0] grant,
    input logic [NUM_PARTS-1:0] owns_any,

    // reserved sectors
    glg_rsv_port_if.src rsv_rd,
    glg_rsv_port_if.src rsv_wr,
    glg_rsv_rsp_if.dst rsv_rsp,

    // status
    output event_t evt,
    output logic idle
);
endmodule
