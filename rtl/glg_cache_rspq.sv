module glg_cache_rspq #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16,
    parameter bit ENGINE_FIRST = 1'b0,
    parameter bit USE_RAM = 1'b0,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // a credit taken by the write stage and checked by the compare stage a cycle earlier,
    // which leaves one spare entry for the engine
    input logic reserve,
    output logic reserve_ok,
    input logic dram_push,
    input logic [WIDTH-1:0] dram_data,

    // engine pushes need one spare credit, and a free cycle unless the dram side yields
    input logic engine_push,
    input logic [WIDTH-1:0] engine_data,
    output logic engine_ok,

    output logic out_valid,
    output logic [WIDTH-1:0] out_data,
    input logic out_ready
);

  /* verilator lint_off UNUSEDSIGNAL */
  // credits keep the queue from filling, and the checker watches full
  logic full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic empty;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] reserved;
  logic [COUNT_W:0] used;
  logic push;
  logic [WIDTH-1:0] push_data;

  assign used = (COUNT_W + 1)'(count) + (COUNT_W + 1)'(reserved);
  assign reserve_ok = used + (COUNT_W + 1)'(reserve) < (COUNT_W + 1)'(DEPTH - 1);
  assign engine_ok = used < (COUNT_W + 1)'(DEPTH - 1) && (ENGINE_FIRST || !dram_push);
  assign push = dram_push || engine_push;
  assign push_data = dram_push ? dram_data : engine_data;

  if (!USE_RAM) begin : g_flops
    glg_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .push(push),
        .push_data(push_data),
        .full(full),
        .pop(out_ready),
        .pop_data(out_data),
        .empty(empty),
        .count(count)
    );
  end else begin : g_ram
    glg_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .push(push),
        .push_data(push_data),
        .full(full),
        .pop(out_ready),
        .pop_data(out_data),
        .empty(empty),
        .count(count)
    );
  end

  assign out_valid = !empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + COUNT_W'(reserve) - COUNT_W'(dram_push);
    end
  end

endmodule
