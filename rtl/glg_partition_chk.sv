module glg_partition_chk
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [SLICES-1:0][WAYS-1:0] handover_ways,
    input logic [SLICES-1:0] handover_busy,
    input logic [SLICES-1:0] handover_done,
    input logic [SLICES-1:0][WAYS-1:0] cpu_ways,
    input logic [SLICES-1:0][WAYS-1:0] acc_ways,
    input logic [SLICES-1:0] walk_idle,
    input logic [SLICES-1:0] lookup
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the slices keep one mode and one hand-over
  same_handover :
  assert property (handover_busy[1] == handover_busy[0] && handover_done[1] == handover_done[0]
                   && handover_ways[1] == handover_ways[0]);

  same_class_ways :
  assert property (cpu_ways[1] == cpu_ways[0] && acc_ways[1] == acc_ways[0]);

  // cross-slice cases
  walks_end_apart :
  cover property (handover_busy[0] && walk_idle != '0 && walk_idle != '1);

  lookups_together :
  cover property (lookup == '1);

endmodule

bind glg_partition glg_partition_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .handover_ways(slice_handover_ways),
    .handover_busy(slice_handover_busy),
    .handover_done(slice_handover_done),
    .cpu_ways({g_slice[1].u_cache.cpu_ways, g_slice[0].u_cache.cpu_ways}),
    .acc_ways({g_slice[1].u_cache.acc_ways, g_slice[0].u_cache.acc_ways}),
    .walk_idle(walk_idle),
    .lookup(ratio_lookup)
);
