module glg_xbar_rsp
  import glg_pkg::*;
#(
    parameter int SRCS  = PART_RSP_SRCS * NUM_PARTS,
    parameter int PORTS = NUM_PORTS,
    parameter int WIDTH = 1
) (
    input logic clk,
    input logic rst_n,

    // partition sources, each addressed to one port
    input logic [SRCS-1:0] src_valid,
    output logic [SRCS-1:0] src_ready,
    input logic [SRCS-1:0][PORT_W-1:0] src_port,
    input logic [SRCS-1:0][WIDTH-1:0] src_data,

    // ports, which always accept
    output logic [PORTS-1:0] out_valid,
    output logic [PORTS-1:0][WIDTH-1:0] out_data
);

  // source skids
  logic [SRCS-1:0] skid_ready;
  logic [SRCS-1:0] head_valid;
  logic [SRCS-1:0] head_pop;
  logic [SRCS-1:0][PORT_W-1:0] head_port;
  logic [SRCS-1:0][WIDTH-1:0] head_data;

  // every source enters a skid so that its ready comes from a flop. Ready is
  // still gated by valid because the sources pop their queues on it.
  for (genvar s = 0; s < SRCS; s++) begin : g_src
    glg_port_skid #(
        .WIDTH(PORT_W + WIDTH)
    ) u_skid (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(src_valid[s]),
        .in_ready(skid_ready[s]),
        .in_data({src_port[s], src_data[s]}),
        .out_valid(head_valid[s]),
        .out_ready(head_pop[s]),
        .out_data({head_port[s], head_data[s]})
    );

    assign src_ready[s] = src_valid[s] && skid_ready[s];
  end

  logic [PORTS-1:0][SRCS-1:0] port_req;
  logic [PORTS-1:0][SRCS-1:0] port_gnt;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    for (genvar s = 0; s < SRCS; s++) begin : g_req
      assign port_req[p][s] = head_valid[s] && (head_port[s] == PORT_W'(p));
    end

    glg_rr_arb #(
        .N(SRCS)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(port_req[p]),
        .gnt(port_gnt[p]),
        .advance(1'b1)
    );

    logic [WIDTH-1:0] winner;

    always_comb begin
      winner = '0;
      for (int s = 0; s < SRCS; s++) begin
        winner |= port_gnt[p][s] ? head_data[s] : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[p] <= 1'b0;
      end else begin
        out_valid[p] <= port_req[p] != '0;
      end
    end

    always_ff @(posedge clk) begin
      out_data[p] <= winner;
    end
  end

  // a skid is popped only by the port that chose it
  always_comb begin
    head_pop = '0;
    for (int p = 0; p < PORTS; p++) begin
      head_pop |= port_gnt[p];
    end
  end

endmodule
