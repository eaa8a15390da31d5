module glg_xbar_rsv_ret
  import glg_pkg::*;
#(
    parameter int PORTS = NUM_PORTS,
    parameter int LANES = NUM_PARTS * QUADS
) (
    input logic clk,
    input logic rst_n,

    // reserved returns of every lane, two register stages to the ports
    input logic [LANES-1:0] ret_valid,
    input rsv_rsp_t [LANES-1:0] ret_rsp,
    output logic [PORTS-1:0] port_valid,
    output rsv_rsp_t [PORTS-1:0] port_rsp
);

  // first stage, near the partitions
  logic [LANES-1:0] ret_valid_q;
  rsv_rsp_t [LANES-1:0] ret_rsp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_q <= '0;
    end else begin
      ret_valid_q <= ret_valid;
    end
  end

  always_ff @(posedge clk) begin
    ret_rsp_q <= ret_rsp;
  end

  // second stage, steered to the port named in the return
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [LANES-1:0] hit;
    rsv_rsp_t merged;

    always_comb begin
      merged = '0;
      for (int l = 0; l < LANES; l++) begin
        hit[l] = ret_valid_q[l] && (ret_rsp_q[l].port == PORT_W'(p));
        merged |= hit[l] ? ret_rsp_q[l] : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_valid[p] <= 1'b0;
      end else begin
        port_valid[p] <= hit != '0;
      end
    end

    always_ff @(posedge clk) begin
      port_rsp[p] <= merged;
    end
  end

endmodule
