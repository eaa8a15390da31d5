(* techmap_celltype = "$sdff" *)
module glg_reset_gate_sdff (
    CLK,
    SRST,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter SRST_POLARITY = 1'b1;
  parameter SRST_VALUE = 0;

  input CLK, SRST;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire run = SRST ^ SRST_POLARITY;
  wire [WIDTH-1:0] next;

  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_bit
      if (SRST_VALUE[i]) begin : g_set
        OR2x2_ASAP7_75t_R u_gate (
            .A(~run),
            .B(D[i]),
            .Y(next[i])
        );
      end else begin : g_clear
        AND2x2_ASAP7_75t_R u_gate (
            .A(run),
            .B(D[i]),
            .Y(next[i])
        );
      end
    end
  endgenerate

  \$dff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .D(next),
      .Q(Q)
  );
endmodule

(* techmap_celltype = "$sdffe" *)
module glg_reset_gate_sdffe (
    CLK,
    SRST,
    EN,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter EN_POLARITY = 1'b1;
  parameter SRST_POLARITY = 1'b1;
  parameter SRST_VALUE = 0;

  input CLK, SRST, EN;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire run = SRST ^ SRST_POLARITY;
  wire [WIDTH-1:0] hold = (EN == EN_POLARITY) ? D : Q;
  wire [WIDTH-1:0] next;

  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_bit
      if (SRST_VALUE[i]) begin : g_set
        OR2x2_ASAP7_75t_R u_gate (
            .A(~run),
            .B(hold[i]),
            .Y(next[i])
        );
      end else begin : g_clear
        AND2x2_ASAP7_75t_R u_gate (
            .A(run),
            .B(hold[i]),
            .Y(next[i])
        );
      end
    end
  endgenerate

  \$dff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .D(next),
      .Q(Q)
  );
endmodule

// the reset acts only while the enable is asserted, so the gate goes before the hold
(* techmap_celltype = "$sdffce" *)
module glg_reset_gate_sdffce (
    CLK,
    SRST,
    EN,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter EN_POLARITY = 1'b1;
  parameter SRST_POLARITY = 1'b1;
  parameter SRST_VALUE = 0;

  input CLK, SRST, EN;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire run = SRST ^ SRST_POLARITY;
  wire [WIDTH-1:0] gated;

  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_bit
      if (SRST_VALUE[i]) begin : g_set
        OR2x2_ASAP7_75t_R u_gate (
            .A(~run),
            .B(D[i]),
            .Y(gated[i])
        );
      end else begin : g_clear
        AND2x2_ASAP7_75t_R u_gate (
            .A(run),
            .B(D[i]),
            .Y(gated[i])
        );
      end
    end
  endgenerate

  \$dff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .D((EN == EN_POLARITY) ? gated : Q),
      .Q(Q)
  );
endmodule
