module glg_port_freelist #(
    parameter int unsigned N = 64,
    localparam int IDX_W = $clog2(N)
) (
    input logic clk,
    input logic rst_n,

    input logic take,
    output logic avail,
    output logic [IDX_W-1:0] head,

    input logic give,
    input logic [IDX_W-1:0] give_idx,

    output logic all_free
);

  // one bit per index, the lowest free index handed out first
  logic [N-1:0] free;
  logic [N-1:0] lowest;
  logic [N-1:0] taken;
  logic [N-1:0] given;

  assign avail = free != '0;
  assign all_free = free == '1;
  assign lowest = free & ~(free - 1'b1);

  always_comb begin
    head = '0;
    for (int unsigned i = 0; i < N; i++) begin
      head |= lowest[i] ? IDX_W'(i) : '0;
    end
  end

  assign taken = take ? lowest : '0;
  assign given = give ? N'(1) << give_idx : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free <= '1;
    end else begin
      free <= (free & ~taken) | given;
    end
  end

endmodule
