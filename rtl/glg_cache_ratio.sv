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

    // accelerator-class lookups leaving the compare stage
    input logic lookup,
    input logic miss,

    output ratio_e ratio,
    output logic   decided
);

  localparam int INTERVAL_W = 16;
  localparam int PRODUCT_W = INTERVAL_W + 8;

  // interval counters
  logic [INTERVAL_W-1:0] lookups;
  logic [INTERVAL_W-1:0] misses;
  logic [INTERVAL_W-1:0] lookups_next;
  logic [INTERVAL_W-1:0] misses_next;
  logic [INTERVAL_W-1:0] lookups_inc;
  logic [INTERVAL_W-1:0] misses_inc;
  logic at_interval;
  logic last;

  // The lookup and miss flags settle late in the compare stage, so the increments and
  // the interval compare are taken from the counters alone and the flags only select.
  assign lookups_inc = lookups + 1'b1;
  assign misses_inc = misses + 1'b1;
  // a frame start may lower the interval below the lookups already counted, so the
  // interval ends at or beyond its length rather than wrapping the counter
  assign at_interval = interval != '0 && lookups_inc >= interval;
  assign lookups_next = lookup ? lookups_inc : lookups;
  assign misses_next = (lookup && miss) ? misses_inc : misses;
  assign last = lookup && at_interval;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable || interval == '0) begin
      lookups <= '0;
      misses  <= '0;
    end else if (last) begin
      lookups <= '0;
      misses  <= '0;
    end else begin
      lookups <= lookups_next;
      misses  <= misses_next;
    end
  end

  // misses x 256 against threshold x lookups, one multiply stage and one compare stage
  logic snap_valid;
  logic [INTERVAL_W-1:0] snap_lookups;
  logic [INTERVAL_W-1:0] snap_misses;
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
