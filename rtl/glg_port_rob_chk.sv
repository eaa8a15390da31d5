module glg_port_rob_chk
  import glg_pkg::*;
#(
    parameter  int BURSTS  = 64,
    localparam int BURST_W = $clog2(BURSTS)
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_fire,
    input logic alloc_first,
    input logic alloc_last,
    input logic [TAG_W-1:0] alloc_slot,
    input logic next_take,
    input logic [TAG_W-1:0] next_slot,
    input logic open,
    input logic [TAG_W-1:0] open_head,
    input logic [BURST_W-1:0] open_burst,
    input logic [OUTSTANDING-1:0] open_mask,
    input logic [OUTSTANDING-1:0] waiting,
    input logic older_waiting,
    input logic [BURSTS-1:0] may_start,
    input logic cur_valid,
    input logic cur_wait
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic others_waiting;

  assign others_waiting = (waiting & ~open_mask) != '0;

  // the registered flag never misses a waiting burst
  a_older_counted :
  assert property (others_waiting |-> older_waiting);

  // every burst is taken once, after its first slot
  a_take_waiting :
  assert property (next_take |-> waiting[next_slot]);

  a_first_slot_free :
  assert property (alloc_fire && alloc_first |-> !waiting[alloc_slot]);

  // a burst still taking slots starts only with no other burst waiting
  a_open_alone :
  assert property (next_take && open && next_slot == open_head |-> !others_waiting);

  a_open_held :
  assert property (open && others_waiting |-> !may_start[open_burst]);

  // the walk waits for a slot only while no other burst waits to start
  a_wait_alone :
  assert property (cur_valid && cur_wait |-> !others_waiting);

  // slots are taken one burst at a time
  a_slots_in_order :
  assert property (alloc_fire |-> open == !alloc_first);

  c_open_started :
  cover property (next_take && open && next_slot == open_head);

  c_open_held :
  cover property (open && older_waiting && alloc_fire && alloc_last);

endmodule

bind glg_port_rob glg_port_rob_chk #(
    .BURSTS(BURSTS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_fire(alloc_fire),
    .alloc_first(alloc_first),
    .alloc_last(alloc_last),
    .alloc_slot(alloc_slot),
    .next_take(next_take),
    .next_slot(next_slot),
    .open(open),
    .open_head(open_head),
    .open_burst(open_burst),
    .open_mask(open_mask),
    .waiting(waiting),
    .older_waiting(older_waiting),
    .may_start(may_start),
    .cur_valid(cur_valid),
    .cur_wait(cur_wait)
);
