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

  logic [COUNT_W-1:0] credit;
  logic [CUBE_MAP_LAT-1:0] pipe_valid;
  logic [CUBE_MAP_LAT-1:0][META_W-1:0] pipe_meta;
  logic empty;
  logic unused_full;
  logic [COUNT_W-1:0] unused_count;

  assign gen_take = gen_valid && credit != '0;
  assign drained  = credit == COUNT_W'(DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit <= COUNT_W'(DEPTH);
    end else begin
      credit <= credit - COUNT_W'(gen_take) + COUNT_W'(pop);
    end
  end

  // beat data in step with the cube map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      pipe_meta  <= '0;
    end else begin
      pipe_valid <= {pipe_valid[CUBE_MAP_LAT-2:0], gen_take};
      pipe_meta  <= {pipe_meta[CUBE_MAP_LAT-2:0], gen_meta};
    end
  end

  glg_fifo #(
      .WIDTH(META_W + $bits(map_t)),
      .DEPTH(DEPTH)
  ) u_mapq (
      .clk(clk),
      .rst_n(rst_n),
      .push(pipe_valid[CUBE_MAP_LAT-1]),
      .push_data({pipe_meta[CUBE_MAP_LAT-1], map_out}),
      .full(unused_full),
      .pop(pop),
      .pop_data({head_meta, head_map}),
      .empty(empty),
      .count(unused_count)
  );

  assign head_valid = !empty;

endmodule
