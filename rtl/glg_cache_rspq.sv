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
    input logic eng_push,
    input logic [WIDTH-1:0] eng_data,
    output logic eng_ok,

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
  assign eng_ok = used < (COUNT_W + 1)'(DEPTH - 1) && (ENGINE_FIRST || !dram_push);
  assign push = dram_push || eng_push;
  assign push_data = dram_push ? dram_data : eng_data;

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
    localparam int PTR_W = $clog2(DEPTH);
    localparam int OUT_DEPTH = 3;
    localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

    // Entries go to a small output queue while the RAM holds none, and through the RAM
    // otherwise. A RAM read is issued only while the output queue has room for it and
    // for the read still in flight, so out_ready never reaches the RAM port.
    logic [PTR_W-1:0] wr_ptr;
    logic [PTR_W-1:0] rd_ptr;
    logic [COUNT_W-1:0] ram_count;
    logic ram_read;
    logic read_back;
    logic direct;
    logic ram_write;
    logic out_push;
    logic [WIDTH-1:0] out_push_data;
    logic [WIDTH-1:0] ram_q;
    logic out_full;
    logic [OUT_COUNT_W-1:0] out_count;

    assign direct = push && ram_count == '0 && !read_back && !out_full;
    assign ram_write = push && !direct;
    assign ram_read = ram_count != '0
        && (OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(read_back)
           < (OUT_COUNT_W + 1)'($unsigned(
        OUT_DEPTH
    ));
    assign out_push = direct || read_back;
    assign out_push_data = read_back ? ram_q : push_data;

    glg_sram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk(clk),
        .wr_en(ram_write),
        .wr_addr(wr_ptr),
        .wr_data(push_data),
        .rd_en(ram_read),
        .rd_addr(rd_ptr),
        .rd_data(ram_q)
    );

    glg_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk(clk),
        .rst_n(rst_n),
        .push(out_push),
        .push_data(out_push_data),
        .full(out_full),
        .pop(out_ready),
        .pop_data(out_data),
        .empty(empty),
        .count(out_count)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
        ram_count <= '0;
        read_back <= 1'b0;
      end else begin
        read_back <= ram_read;
        if (ram_write) begin
          wr_ptr <= (wr_ptr == PTR_W'($unsigned(DEPTH - 1))) ? '0 : wr_ptr + 1'b1;
        end
        if (ram_read) begin
          rd_ptr <= (rd_ptr == PTR_W'($unsigned(DEPTH - 1))) ? '0 : rd_ptr + 1'b1;
        end
        ram_count <= ram_count + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      end
    end

    assign count = ram_count + COUNT_W'(read_back) + COUNT_W'(out_count);
    assign full  = count == COUNT_W'($unsigned(DEPTH));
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
