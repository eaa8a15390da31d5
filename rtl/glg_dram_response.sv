module glg_dram_response
  import glg_pkg::*;
#(
    localparam int ENTRIES = 32,
    localparam int IDX_W = $clog2(ENTRIES),
    localparam int FWD_DEPTH = 8,
    localparam int FWD_COUNT_W = $clog2(FWD_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // forward data copy, filled at write allocation
    input logic alloc,
    input logic [IDX_W-1:0] alloc_idx,
    input logic [DATA_W-1:0] alloc_data,

    // read answered from a queued full-sector write
    input logic fwd_hit,
    input logic [IDX_W-1:0] fwd_idx,
    input logic [DRAM_TAG_W-1:0] fwd_tag,
    input logic [HALVES-1:0] fwd_poison,
    output logic [FWD_COUNT_W-1:0] fwd_count,

    // read column command and its data
    input logic rd_issue,
    input logic [DRAM_TAG_W-1:0] rd_tag,
    output logic tag_full,
    output logic tag_full_next,
    input logic rdata_valid,
    input logic [DATA_W-1:0] rdata,
    input logic [HALVES-1:0] rerr,

    output logic  rsp_valid,
    output drsp_t rsp
);

  localparam int FWD_W = DRAM_TAG_W + HALVES + DATA_W;
  localparam int TAG_DEPTH = 32;
  localparam int TAG_COUNT_W = $clog2(TAG_DEPTH + 1);

  logic fwd_pend;
  logic [DRAM_TAG_W-1:0] fwd_pend_tag;
  logic [HALVES-1:0] fwd_pend_poison;
  logic [DATA_W-1:0] fwd_data;
  logic fwd_empty;
  logic fwd_pop;
  logic [FWD_W-1:0] fwd_head;

  // the full and empty flags are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic fwd_full;
  logic tag_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DRAM_TAG_W-1:0] tag_head;
  logic [TAG_COUNT_W-1:0] tag_count;

  // second copy of the write data, so a forward never waits on the write path
  glg_sram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(DATA_W)
  ) u_forward_data (
      .clk(clk),
      .wr_en(alloc),
      .wr_addr(alloc_idx),
      .wr_data(alloc_data),
      .rd_en(fwd_hit),
      .rd_addr(fwd_idx),
      .rd_data(fwd_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_pend <= 1'b0;
    end else begin
      fwd_pend <= fwd_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (fwd_hit) begin
      fwd_pend_tag <= fwd_tag;
      fwd_pend_poison <= fwd_poison;
    end
  end

  glg_fifo_ram #(
      .WIDTH(FWD_W),
      .DEPTH(FWD_DEPTH)
  ) u_forward_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(fwd_pend),
      .push_data({fwd_pend_tag, fwd_pend_poison, fwd_data}),
      .full(fwd_full),
      .pop(fwd_pop),
      .pop_data(fwd_head),
      .empty(fwd_empty),
      .count(fwd_count)
  );

  // read tags in flight
  glg_fifo #(
      .WIDTH(DRAM_TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(rd_issue),
      .push_data(rd_tag),
      .full(tag_full),
      .pop(rdata_valid),
      .pop_data(tag_head),
      .empty(tag_empty),
      .count(tag_count)
  );

  // the tag buffer stays or becomes full unless read data pops it
  assign tag_full_next = !rdata_valid
      && (tag_full || (rd_issue && tag_count == TAG_COUNT_W'(TAG_DEPTH - 1)));

  // dram data first, forwarded data in the gaps
  assign fwd_pop = !rdata_valid && !fwd_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= rdata_valid || fwd_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (rdata_valid) begin
      rsp.tag  <= tag_head;
      rsp.err  <= rerr;
      rsp.data <= rdata;
    end else begin
      rsp.tag  <= fwd_head[FWD_W-1-:DRAM_TAG_W];
      rsp.err  <= fwd_head[DATA_W+:HALVES];
      rsp.data <= fwd_head[DATA_W-1:0];
    end
  end

endmodule
