module glg_dram_sched
  import glg_pkg::*;
#(
    parameter int PART = 0
) (
    input logic clk,
    input logic rst_n,
    glg_cfg_if.unit cfg,
    glg_dreq_if.sched req,
    glg_dram_if.ctrl phy
);
endmodule
