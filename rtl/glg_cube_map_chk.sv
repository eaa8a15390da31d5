module glg_cube_map_chk
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid,
    input logic out_decerr,
    input logic out_dram,
    input logic [PART_W-1:0] out_part,
    input logic [SLICE_W-1:0] out_slice
);

  localparam int AGE_W = $clog2(CUBE_MAP_LAT + 1);

  // cycles since reset, saturating at the decode latency
  logic [AGE_W-1:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (age != AGE_W'(CUBE_MAP_LAT)) begin
      age <= age + 1'b1;
    end
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      age == AGE_W'(CUBE_MAP_LAT) |-> out_valid == $past(
      in_valid, CUBE_MAP_LAT
  ));

  a_no_output_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) age != AGE_W'(CUBE_MAP_LAT) |-> !out_valid);

  a_partition_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_decerr |-> 32'(out_part) < NUM_PARTS);

  a_slice_dram_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_decerr && !out_dram |-> out_slice == '0);

  c_second_slice :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_decerr && out_dram && out_slice != '0);

endmodule

bind glg_cube_map glg_cube_map_chk u_cube_map_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .out_valid(out_valid),
    .out_decerr(out.decerr),
    .out_dram(out.dram),
    .out_part(out.part),
    .out_slice(out.slice)
);
