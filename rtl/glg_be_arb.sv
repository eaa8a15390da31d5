module glg_be_arb
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // scratchpad lanes and cache-side queues
    glg_sreq_if.dst lane[QUADS],
    glg_sreq_if.dst cache_req[QUADS],

    // reserved lanes
    glg_rsv_lane_if.dst rsv[QUADS],
    glg_rsv_rsp_if.src rsv_rsp[QUADS],

    // owners of bank cycle now + LOCAL_LEAD
    input grant_t local_grant,

    // data array
    glg_bank_if.arb bank,

    // responses to ports, and internal results to the cache side
    glg_rrsp_if.src rrsp[QUADS],
    glg_wrsp_if.src wrsp[QUADS],
    output logic [QUADS-1:0] int_rd_valid,
    output bank_rd_t [QUADS-1:0] int_rd,
    output logic [QUADS-1:0] int_ack_valid,
    output bank_ack_t [QUADS-1:0] int_ack
);
endmodule
