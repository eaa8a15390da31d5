module glg_rr_arb #(
    parameter int N = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    output logic [N-1:0] gnt,
    input logic advance,

    // requesters after the last winner
    output logic [N-1:0] mask
);

  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req & mask;
  assign masked_gnt = masked_req & ~(masked_req - 1'b1);
  assign plain_gnt = req & ~(req - 1'b1);
  assign gnt = (masked_req != '0) ? masked_gnt : plain_gnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && gnt != '0) begin
      // requesters strictly above the winner keep priority next time
      mask <= ~((gnt << 1) - 1'b1);
    end
  end

endmodule
