module glg_xbar_rsp
  import glg_pkg::*;
#(
    parameter int SRCS  = PART_RSP_SRCS * NUM_PARTS,
    parameter int PORTS = NUM_PORTS,
    parameter int WIDTH = 1,
    parameter int CMP_BASE = 0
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
    output logic [PORTS-1:0][WIDTH-1:0] out_data,

    // lockstep arbiter copies
    input logic inject,
    input logic [SAFE_INDEX_W-1:0] inject_index,
    output logic mismatch
);

  // source registers
  logic [SRCS-1:0] head_valid;
  logic [SRCS-1:0] head_pop;
  logic [SRCS-1:0] head_load;
  logic [SRCS-1:0][PORT_W-1:0] head_port;
  logic [SRCS-1:0][WIDTH-1:0] head_data;

  // A source is taken into its register when the register is empty or is
  // read this cycle, so its ready starts at a flop of this unit. Ready is
  // gated by valid because the sources pop their queues on it.
  assign head_load = ~head_valid | head_pop;
  assign src_ready = src_valid & head_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= '0;
    end else begin
      for (int s = 0; s < SRCS; s++) begin
        if (head_load[s]) begin
          head_valid[s] <= src_valid[s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SRCS; s++) begin
      if (src_ready[s]) begin
        head_port[s] <= src_port[s];
        head_data[s] <= src_data[s];
      end
    end
  end

  logic [PORTS-1:0][SRCS-1:0] port_req;
  logic [PORTS-1:0][SRCS-1:0] port_gnt;
  logic [PORTS-1:0] port_mismatch;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    for (genvar s = 0; s < SRCS; s++) begin : g_req
      assign port_req[p][s] = head_valid[s] && (head_port[s] == PORT_W'(p));
    end

    glg_rr_arb_lockstep #(
        .N(SRCS),
        .BASE(CMP_BASE + 2 * SRCS * p)
    ) u_lock (
        .clk(clk),
        .rst_n(rst_n),
        .req(port_req[p]),
        .gnt(port_gnt[p]),
        .advance(1'b1),
        .inject(inject),
        .inject_index(inject_index),
        .mismatch(port_mismatch[p])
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

  assign mismatch = |port_mismatch;

  // a register is read only by the port that chose it
  always_comb begin
    head_pop = '0;
    for (int p = 0; p < PORTS; p++) begin
      head_pop |= port_gnt[p];
    end
  end

endmodule
