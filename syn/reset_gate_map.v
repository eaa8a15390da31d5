// gate row of all three cells, using run, WIDTH and SRST_VALUE where it is expanded
// it is a macro because a module would be mapped in a later techmap round, and that cell
// order changes the netlist that ABC maps
`define GLG_RESET_GATE_ROW(row_in, row_out) \
  genvar i; \
  generate \
    for (i = 0; i < WIDTH; i = i + 1) begin : g_bit \
      if (SRST_VALUE[i]) begin : g_set \
        OR2x2_ASAP7_75t_R u_gate ( \
            .A(~run), \
            .B(row_in[i]), \
            .Y(row_out[i]) \
        ); \
      end else begin : g_clear \
        AND2x2_ASAP7_75t_R u_gate ( \
            .A(run), \
            .B(row_in[i]), \
            .Y(row_out[i]) \
        ); \
      end \
    end \
  endgenerate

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

  `GLG_RESET_GATE_ROW(D, next)

  \$dff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .D  (next),
      .Q  (Q)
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

  `GLG_RESET_GATE_ROW(hold, next)

  \$dff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .D  (next),
      .Q  (Q)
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

  `GLG_RESET_GATE_ROW(D, gated)

  \$dff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .D  ((EN == EN_POLARITY) ? gated : Q),
      .Q  (Q)
  );
endmodule

`undef GLG_RESET_GATE_ROW
