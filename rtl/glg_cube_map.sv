module glg_cube_map
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    glg_cfg_if.unit cfg,
    input logic in_valid,
    input logic [ADDR_W-1:0] in_addr,
    input logic in_epoch,
    output logic out_valid,
    output map_t out
);
endmodule
