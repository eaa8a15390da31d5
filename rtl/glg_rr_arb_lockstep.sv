module glg_rr_arb_lockstep
  import glg_pkg::*;
#(
    parameter  int N     = 4,
    parameter  int BASE  = 0,
    localparam int CMP_W = 2 * N
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    output logic [N-1:0] gnt,
    input logic advance,

    // self-test and the compare result
    input logic inject,
    input logic [SAFE_INDEX_W-1:0] inject_index,
    output logic mismatch
);

  logic [N-1:0] mask;

  // both copies stay separate instances through synthesis
  (* keep_hierarchy *)
  glg_rr_arb #(
      .N(N)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .gnt(gnt),
      .advance(advance),
      .mask(mask)
  );

  // copy, two cycles behind, reset included
  logic copy_rst_n;
  logic copy_advance;
  logic [N-1:0] copy_req;
  logic [N-1:0] copy_gnt;
  logic [N-1:0] copy_mask;

  glg_lockstep_pipe #(
      .WIDTH(N + 2),
      .DEPTH(LOCKSTEP_DELAY)
  ) u_in_pipe (
      .clk(clk),
      .in_value({rst_n, advance, req}),
      .out_value({copy_rst_n, copy_advance, copy_req})
  );

  (* keep_hierarchy *)
  glg_rr_arb #(
      .N(N)
  ) u_arb_copy (
      .clk(clk),
      .rst_n(copy_rst_n),
      .req(copy_req),
      .gnt(copy_gnt),
      .advance(copy_advance),
      .mask(copy_mask)
  );

  // grant in the low bits, pointer mask above
  logic [CMP_W-1:0] main_late;

  glg_lockstep_pipe #(
      .WIDTH(CMP_W),
      .DEPTH(LOCKSTEP_DELAY)
  ) u_out_pipe (
      .clk(clk),
      .in_value({mask, gnt}),
      .out_value(main_late)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  glg_lockstep_cmp #(
      .WIDTH(CMP_W),
      .BASE (BASE)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .main_value(main_late),
      .copy_value({copy_mask, copy_gnt}),
      .inject(inject),
      .inject_index(inject_index),
      .enable(),
      .mismatch(mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
