module glg_port_freelist #(
    parameter int unsigned N = 64,
    localparam int IDX_W = $clog2(N),
    localparam int COUNT_W = $clog2(N + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic take,
    output logic avail,
    output logic [IDX_W-1:0] head,

    input logic give,
    input logic [IDX_W-1:0] give_idx,

    output logic [COUNT_W-1:0] count,
    output logic all_free
);

  // circular list of free indices, holding every index after reset
  logic [IDX_W-1:0] list[N];
  logic [IDX_W-1:0] rd_ptr;
  logic [IDX_W-1:0] wr_ptr;
  logic do_take;

  assign avail = count != '0;
  assign all_free = count == COUNT_W'(N);
  assign head = list[rd_ptr];
  assign do_take = take && avail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < N; i++) begin
        list[i] <= IDX_W'(i);
      end
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= COUNT_W'(N);
    end else begin
      if (give) begin
        list[wr_ptr] <= give_idx;
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (do_take) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (give && !do_take) begin
        count <= count + 1'b1;
      end else if (do_take && !give) begin
        count <= count - 1'b1;
      end
    end
  end

endmodule
