module glg_cache_ratio
  import glg_pkg::*;
  import glg_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic enable,
    input logic [7:0] thr_low,
    input logic [7:0] thr_high,
    input logic [15:0] interval,

    // accelerator-class lookups of the slices, registered after their compare stages
    input logic [SLICES-1:0] lookup,
    input logic [SLICES-1:0] miss,

    output ratio_e ratio,
    output logic   decided
);

  localparam int INTERVAL_W = 16;
  localparam int SUM_W = INTERVAL_W + 1;
  localparam int PRODUCT_W = SUM_W + 8;

  // lookups and misses of the cycle, none, one or two
  logic [1:0] lookup_count;
  logic [1:0] miss_count;

  assign lookup_count = 2'(lookup[0]) + 2'(lookup[1]);
  assign miss_count   = 2'(lookup[0] && miss[0]) + 2'(lookup[1] && miss[1]);

  // interval counters
  logic [INTERVAL_W-1:0] lookups;
  logic [INTERVAL_W-1:0] misses;
  logic [SUM_W-1:0] lookups_next;
  logic [SUM_W-1:0] misses_next;
  logic [SUM_W-1:0] lookups_one;
  logic [SUM_W-1:0] lookups_two;
  logic [SUM_W-1:0] misses_one;
  logic [SUM_W-1:0] misses_two;
  logic at_interval_one;
  logic at_interval_two;
  logic last;

  // Both sums and both interval compares are taken from the counters alone, and the flags
  // only select. The sums are a bit wider than the counters, because two lookups can pass
  // the largest interval.
  assign lookups_one = SUM_W'(lookups) + 1'b1;
  assign lookups_two = SUM_W'(lookups) + SUM_W'(2'd2);
  assign misses_one = SUM_W'(misses) + 1'b1;
  assign misses_two = SUM_W'(misses) + SUM_W'(2'd2);

  // a frame start may lower the interval below the lookups already counted, so the
  // interval ends at or beyond its length rather than wrapping the counter
  assign at_interval_one = interval != '0 && lookups_one >= SUM_W'(interval);
  assign at_interval_two = interval != '0 && lookups_two >= SUM_W'(interval);

  always_comb begin
    case (lookup_count)
      2'd0: lookups_next = SUM_W'(lookups);
      2'd1: lookups_next = lookups_one;
      default: lookups_next = lookups_two;
    endcase
    case (miss_count)
      2'd0: misses_next = SUM_W'(misses);
      2'd1: misses_next = misses_one;
      default: misses_next = misses_two;
    endcase
  end

  // both lookups of a cycle fall in the interval that the first of them is counted in
  assign last = (lookup_count == 2'd1 && at_interval_one)
             || (lookup_count == 2'd2 && at_interval_two);

  always_ff @(posedge clk) begin
    if (!rst_n || !enable || interval == '0) begin
      lookups <= '0;
      misses  <= '0;
    end else if (last) begin
      lookups <= '0;
      misses  <= '0;
    end else begin
      lookups <= lookups_next[INTERVAL_W-1:0];
      misses  <= misses_next[INTERVAL_W-1:0];
    end
  end

  // misses x 256 against threshold x lookups, one multiply stage and one compare stage
  logic snap_valid;
  logic [SUM_W-1:0] snap_lookups;
  logic [SUM_W-1:0] snap_misses;
  logic [7:0] snap_thr_low;
  logic [7:0] snap_thr_high;
  logic prod_valid;
  logic [PRODUCT_W-1:0] prod_low;
  logic [PRODUCT_W-1:0] prod_high;
  logic [PRODUCT_W-1:0] scaled;

  // An interval that ended while enabled is decided with the thresholds of its last lookup,
  // even when a frame start disables the controller or changes them before the decision lands.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_valid <= 1'b0;
      prod_valid <= 1'b0;
    end else begin
      snap_valid <= enable && last;
      prod_valid <= snap_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (last) begin
      snap_lookups  <= lookups_next;
      snap_misses   <= misses_next;
      snap_thr_low  <= thr_low;
      snap_thr_high <= thr_high;
    end
    if (snap_valid) begin
      prod_low  <= PRODUCT_W'(snap_thr_low) * PRODUCT_W'(snap_lookups);
      prod_high <= PRODUCT_W'(snap_thr_high) * PRODUCT_W'(snap_lookups);
      scaled    <= {snap_misses, 8'h00};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ratio   <= RATIO_1_1;
      decided <= 1'b0;
    end else begin
      decided <= prod_valid;
      if (prod_valid) begin
        if (scaled < prod_low) begin
          ratio <= RATIO_1_7;
        end else if (scaled < prod_high) begin
          ratio <= RATIO_1_3;
        end else begin
          ratio <= RATIO_1_1;
        end
      end
    end
  end

endmodule
