module tb_sram_asap7 (
    input logic clk,

    input logic p0_en,
    input logic [1:0] p0_we,
    input logic [13:0] p0_addr,
    input logic [77:0] p0_wdata,
    output logic [77:0] p0_rdata,

    input logic p1_en,
    input logic [1:0] p1_we,
    input logic [7:0] p1_addr,
    input logic [77:0] p1_wdata,
    output logic [77:0] p1_rdata,

    input logic p2_en,
    input logic [1:0] p2_we,
    input logic [3:0] p2_addr,
    input logic [63:0] p2_wdata,
    output logic [63:0] p2_rdata,

    input logic r0_wr_en,
    input logic [5:0] r0_wr_addr,
    input logic [255:0] r0_wr_data,
    input logic r0_rd_en,
    input logic [5:0] r0_rd_addr,
    output logic [255:0] r0_rd_data,

    input logic r1_wr_en,
    input logic [4:0] r1_wr_addr,
    input logic [255:0] r1_wr_data,
    input logic r1_rd_en,
    input logic [4:0] r1_rd_addr,
    output logic [255:0] r1_rd_data,

    input logic r2_wr_en,
    input logic [7:0] r2_wr_addr,
    input logic [69:0] r2_wr_data,
    input logic r2_rd_en,
    input logic [7:0] r2_rd_addr,
    output logic [69:0] r2_rd_data
);

  // bank array at full size, eight macro rows
  glg_sram_1p #(
      .DEPTH(16384),
      .WIDTH(78),
      .SEGMENTS(2)
  ) u_p0 (
      .clk(clk),
      .en(p0_en),
      .we(p0_we),
      .addr(p0_addr),
      .wdata(p0_wdata),
      .rdata(p0_rdata)
  );

  // bank array at reduced size, two macro columns per granule
  glg_sram_1p #(
      .DEPTH(256),
      .WIDTH(78),
      .SEGMENTS(2)
  ) u_p1 (
      .clk(clk),
      .en(p1_en),
      .we(p1_we),
      .addr(p1_addr),
      .wdata(p1_wdata),
      .rdata(p1_rdata)
  );

  // small enough for flops
  glg_sram_1p #(
      .DEPTH(16),
      .WIDTH(64),
      .SEGMENTS(2)
  ) u_p2 (
      .clk(clk),
      .en(p2_en),
      .we(p2_we),
      .addr(p2_addr),
      .wdata(p2_wdata),
      .rdata(p2_rdata)
  );

  // reorder buffer shape
  glg_sram_1r1w #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_r0 (
      .clk(clk),
      .wr_en(r0_wr_en),
      .wr_addr(r0_wr_addr),
      .wr_data(r0_wr_data),
      .rd_en(r0_rd_en),
      .rd_addr(r0_rd_addr),
      .rd_data(r0_rd_data)
  );

  // half-filled macros
  glg_sram_1r1w #(
      .DEPTH(32),
      .WIDTH(256)
  ) u_r1 (
      .clk(clk),
      .wr_en(r1_wr_en),
      .wr_addr(r1_wr_addr),
      .wr_data(r1_wr_data),
      .rd_en(r1_rd_en),
      .rd_addr(r1_rd_addr),
      .rd_data(r1_rd_data)
  );

  // two macro rows of the deeper register file
  glg_sram_1r1w #(
      .DEPTH(256),
      .WIDTH(70)
  ) u_r2 (
      .clk(clk),
      .wr_en(r2_wr_en),
      .wr_addr(r2_wr_addr),
      .wr_data(r2_wr_data),
      .rd_en(r2_rd_en),
      .rd_addr(r2_rd_addr),
      .rd_data(r2_rd_data)
  );

endmodule
