module glg_cache
  import glg_pkg::*;
#(
    parameter int PART = 0
) (
    input logic clk,
    input logic rst_n,
    glg_cfg_if.unit cfg,

    // dram-space lane
    glg_sreq_if.dst lane,

    // hits, victim reads and fills toward the quadrant arbiter
    glg_sreq_if.src bank_req[QUADS],
    input logic [QUADS-1:0] int_rd_valid,
    input bank_rd_t [QUADS-1:0] int_rd,
    input logic [QUADS-1:0] int_ack_valid,
    input bank_ack_t [QUADS-1:0] int_ack,

    // responses served from the dram side
    glg_rrsp_if.src rrsp,
    glg_wrsp_if.src wrsp,

    // dram channel scheduler
    glg_dreq_if.client dram,

    output event_t evt,
    output logic init_done
);
endmodule
