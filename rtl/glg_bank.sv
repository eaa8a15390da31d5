module glg_bank
  import glg_pkg::*;
#(
    parameter int PART = 0
) (
    input logic clk,
    input logic rst_n,
    glg_cfg_if.unit cfg,
    glg_bank_if.bank bus,
    output event_t evt
);
endmodule
