// the read response network, the wider of the two instances in glg_xbar
module glg_xbar_rsp_flat
  import glg_pkg::*;
#(
    localparam int SRCS = PART_RSP_SRCS * NUM_PARTS
) (
    input logic clk,
    input logic rst_n,

    input logic [SRCS-1:0] src_valid,
    output logic [SRCS-1:0] src_ready,
    input logic [SRCS-1:0][PORT_W-1:0] src_port,
    input rrsp_t [SRCS-1:0] src_data,

    output logic  [NUM_PORTS-1:0] out_valid,
    output rrsp_t [NUM_PORTS-1:0] out_data,

    input logic inject,
    input logic [SAFE_INDEX_W-1:0] inject_index,
    output logic mismatch
);

  glg_xbar_rsp #(
      .SRCS (SRCS),
      .PORTS(NUM_PORTS),
      .WIDTH($bits(rrsp_t))
  ) u_xbar_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_port (src_port),
      .src_data (src_data),
      .out_valid(out_valid),
      .out_data (out_data),
      .inject   (inject),
      .inject_index(inject_index),
      .mismatch (mismatch)
  );

endmodule
