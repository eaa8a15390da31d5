module glg_xbar
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // port side
    glg_sreq_if.dst port_req[NUM_PORTS],
    glg_rrsp_if.src port_rrsp[NUM_PORTS],
    glg_wrsp_if.src port_wrsp[NUM_PORTS],
    glg_rsv_port_if.dst port_rsv_rd[NUM_PORTS],
    glg_rsv_port_if.dst port_rsv_wr[NUM_PORTS],
    glg_rsv_rsp_if.src port_rsv_rsp[NUM_PORTS],

    // partition side, quadrant q of partition k at index k * QUADS + q
    glg_sreq_if.src sp_lane[NUM_PARTS*QUADS],
    glg_sreq_if.src dram_lane[NUM_PARTS],
    glg_rrsp_if.dst sp_rrsp[NUM_PARTS*QUADS],
    glg_wrsp_if.dst sp_wrsp[NUM_PARTS*QUADS],
    glg_rrsp_if.dst dram_rrsp[NUM_PARTS],
    glg_wrsp_if.dst dram_wrsp[NUM_PARTS],
    glg_rsv_lane_if.src rsv_lane[NUM_PARTS*QUADS],
    glg_rsv_rsp_if.dst rsv_rsp[NUM_PARTS*QUADS],

    // grant broadcast
    input grant_t [NUM_PARTS-1:0] part_grant,
    input logic [NUM_PARTS-1:0][NUM_PORTS-1:0] part_owns,
    output grant_t [NUM_PARTS-1:0] port_grant,
    output logic [NUM_PARTS-1:0][NUM_PORTS-1:0] port_owns
);
endmodule
