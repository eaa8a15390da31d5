module glg_fifo_ram #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 8,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1),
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

  // The queue sits in a 1r1w RAM and its two oldest entries in flops, so the
  // head comes from a register. An entry pushed while the RAM holds nothing
  // skips it, and a RAM read is started whenever the head registers will have
  // room for it, which keeps one pop a cycle going.
  localparam int HEAD_SLOTS = 2;
  localparam int HEAD_W = $clog2(HEAD_SLOTS + 1);

  logic [HEAD_SLOTS-1:0][WIDTH-1:0] head_data;
  logic [HEAD_W-1:0] head_count;
  logic [HEAD_W-1:0] head_kept;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] ram_count;
  logic read_pending;
  logic [WIDTH-1:0] ram_data;
  logic do_push;
  logic do_pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [HEAD_W-1:0] head_next;

  assign full = count == FULL_COUNT;
  assign empty = head_count == '0;
  assign pop_data = head_data[0];

  assign do_push = push && !full;
  assign do_pop = pop && !empty;
  assign head_kept = head_count - HEAD_W'(do_pop);

  // A push skips the RAM when nothing older waits in it. It then lands behind
  // the word the RAM returns this cycle, so the head never runs dry while an
  // entry is still on its way out.
  assign head_next = head_kept + HEAD_W'(read_pending);
  assign bypass = do_push && ram_count == '0 && head_next < HEAD_W'(HEAD_SLOTS);
  assign ram_write = do_push && !bypass;
  assign ram_read = ram_count != '0 && head_next < HEAD_W'(HEAD_SLOTS);

  glg_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .wr_en(ram_write),
      .wr_addr(wr_ptr),
      .wr_data(push_data),
      .rd_en(ram_read),
      .rd_addr(rd_ptr),
      .rd_data(ram_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_count <= '0;
      wr_ptr <= '0;
      rd_ptr <= '0;
      ram_count <= '0;
      read_pending <= 1'b0;
      count <= '0;
    end else begin
      head_count   <= head_next + HEAD_W'(bypass);
      read_pending <= ram_read;
      if (ram_write) begin
        wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (ram_read) begin
        rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      ram_count <= ram_count + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      count <= count + COUNT_W'(do_push) - COUNT_W'(do_pop);
    end
  end

  // head registers: shift on a pop, then append the RAM word and the bypassed
  // push behind what is kept
  always_ff @(posedge clk) begin
    if (do_pop) begin
      head_data[0] <= head_data[1];
    end
    if (read_pending) begin
      head_data[head_kept[0]] <= ram_data;
    end
    if (bypass) begin
      head_data[head_next[0]] <= push_data;
    end
  end

endmodule
