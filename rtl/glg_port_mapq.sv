module glg_port_mapq
  import glg_pkg::*;
#(
    parameter int META_W = 1,
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // beats toward the cube map, taken only with room reserved behind it
    input logic gen_valid,
    input logic [META_W-1:0] gen_meta,
    output logic gen_take,

    // cube map result, CUBE_MAP_LAT cycles after the take
    input map_t map_out,

    // decoded beats in order
    output logic head_valid,
    output logic [META_W-1:0] head_meta,
    output map_t head_map,
    input logic pop,
    output logic drained
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  // A beat's entry is taken with its meta data when it enters the cube map, and its map
  // result joins it CUBE_MAP_LAT cycles later.
  logic [CUBE_MAP_LAT-1:0] pipe_valid;
  logic meta_full;
  logic meta_empty;
  logic map_empty;
  logic unused_map_full;
  logic [COUNT_W-1:0] unused_meta_count;
  logic [COUNT_W-1:0] unused_map_count;

  assign gen_take = gen_valid && !meta_full;
  assign drained  = meta_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[CUBE_MAP_LAT-2:0], gen_take};
    end
  end

  glg_fifo #(
      .WIDTH(META_W),
      .DEPTH(DEPTH)
  ) u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .push(gen_take),
      .push_data(gen_meta),
      .full(meta_full),
      .pop(pop),
      .pop_data(head_meta),
      .empty(meta_empty),
      .count(unused_meta_count)
  );

  glg_fifo #(
      .WIDTH($bits(map_t)),
      .DEPTH(DEPTH)
  ) u_mapq (
      .clk(clk),
      .rst_n(rst_n),
      .push(pipe_valid[CUBE_MAP_LAT-1]),
      .push_data(map_out),
      .full(unused_map_full),
      .pop(pop),
      .pop_data(head_map),
      .empty(map_empty),
      .count(unused_map_count)
  );

  assign head_valid = !map_empty;

endmodule
