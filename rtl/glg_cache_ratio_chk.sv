module glg_cache_ratio_chk
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [SLICES-1:0] lookup,
    input logic [15:0] lookups,
    input logic [15:0] misses,
    input logic last,
    input logic decided
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A $past value in the first cycle after a reset of one cycle still comes from before the
  // reset, so the properties that sample the cycle before are off in that cycle.
  logic past_rst_n;

  always_ff @(posedge clk) begin
    past_rst_n <= rst_n;
  end

  misses_within_lookups :
  assert property (misses <= lookups);

  // an interval that ends clears both counts for the next, whatever the lookups of its
  // last cycle
  counts_cleared :
  assert property (last |=> lookups == '0 && misses == '0);

  decision_three_cycles :
  assert property (enable && last |-> ##3 decided);

  two_lookups_end_interval :
  cover property (last && lookup == '1);

  one_of_two_ends_interval :
  cover property (disable iff (!rst_n || !past_rst_n) last && $onehot(
      lookup
  ) && $past(
      lookup == '1
  ));

  ratio_decision :
  cover property (decided);

endmodule

bind glg_cache_ratio glg_cache_ratio_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .lookup(lookup),
    .lookups(lookups),
    .misses(misses),
    .last(last),
    .decided(decided)
);
