module glg_regs
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apb4
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    // timing engine, registered once at the top
    input logic chirp_start,
    input logic frame_start,
    input logic [63:0] time_now,

    // modes
    glg_cfg_if.regs cfg,

    // status and events
    input logic init_done,
    input logic [NUM_PARTS-1:0] full_table,
    input event_t [NUM_PORTS-1:0] port_evt,
    input event_t [NUM_PARTS-1:0] part_evt,
    input logic [NUM_PORTS-1:0][5:0] rd_bytes,
    input logic [NUM_PORTS-1:0][5:0] wr_bytes,

    output logic irq_error,
    output logic irq_deadline
);
endmodule
