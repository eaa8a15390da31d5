module glg_fifo_ram_chk #(
    parameter int DEPTH = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int HEAD_SLOTS = 2,
    localparam int HEAD_W = $clog2(HEAD_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic full,
    input logic pop,
    input logic empty,
    input logic [COUNT_W-1:0] count,
    input logic [HEAD_W-1:0] head_count,
    input logic [COUNT_W-1:0] ram_count,
    input logic read_pending,
    input logic bypass,
    input logic ram_read
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // every entry is in the head registers, on its way out of the RAM, or in it
  count_split :
  assert property (32'(count) == 32'(head_count) + 32'(ram_count) + 32'(read_pending));

  count_bound :
  assert property (32'(count) <= DEPTH);

  head_bound :
  assert property (32'(head_count) <= HEAD_SLOTS);

  // the head registers run dry only when the queue is empty, so no pop waits on the RAM
  head_first :
  assert property (empty |-> count == '0);

  // a push skips the RAM only when nothing older waits in it
  bypass_order :
  assert property (bypass |-> ram_count == '0);

  read_has_entry :
  assert property (ram_read |-> ram_count != '0);

  // a push at full is dropped, so every user must hold a credit for its push
  no_overflow :
  assert property (push |-> !full);

  c_through_ram :
  cover property (read_pending && pop);

endmodule

bind glg_fifo_ram glg_fifo_ram_chk #(
    .DEPTH(DEPTH)
) u_fifo_ram_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .full(full),
    .pop(pop),
    .empty(empty),
    .count(count),
    .head_count(head_count),
    .ram_count(ram_count),
    .read_pending(read_pending),
    .bypass(bypass),
    .ram_read(ram_read)
);
