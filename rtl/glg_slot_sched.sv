module glg_slot_sched
  import glg_pkg::*;
#(
    parameter int PART = 0
) (
    input logic clk,
    input logic rst_n,
    glg_cfg_if.unit cfg,
    input logic chirp_start,
    input logic frame_start,
    output grant_t grant,
    output logic [NUM_PORTS-1:0] owns_any,
    output grant_t local_grant,
    output logic full_table
);
endmodule
