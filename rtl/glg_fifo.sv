module glg_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1),
    localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [WIDTH-1:0] push_data,
    output logic full,
    input logic pop,
    output logic [WIDTH-1:0] pop_data,
    output logic empty,
    output logic [COUNT_W-1:0] count
);

  logic [WIDTH-1:0] slots[DEPTH];
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic do_push;
  logic do_pop;

  assign do_push = push && !full;
  assign do_pop = pop && !empty;
  assign full = count == FULL_COUNT;
  assign empty = count == '0;
  assign pop_data = slots[head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (do_push) begin
        tail <= (tail == LAST) ? '0 : tail + 1'b1;
      end
      if (do_pop) begin
        head <= (head == LAST) ? '0 : head + 1'b1;
      end
      if (do_push && !do_pop) begin
        count <= count + 1'b1;
      end else if (do_pop && !do_push) begin
        count <= count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) begin
      slots[tail] <= push_data;
    end
  end

endmodule
