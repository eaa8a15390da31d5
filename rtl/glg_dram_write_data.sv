module glg_dram_write_data
  import glg_pkg::*;
#(
    localparam int ENTRIES = 32,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic [7:0] wl,

    // data buffer fill at write allocation
    input logic alloc,
    input logic [IDX_W-1:0] alloc_idx,
    input logic [DATA_W-1:0] alloc_data,
    input logic [STRB_W-1:0] alloc_mask,
    input logic [HALVES-1:0] alloc_poison,

    // write column command
    input logic issue,
    input logic [IDX_W-1:0] issue_idx,

    // queue entry whose data is read
    output logic release_en,
    output logic [IDX_W-1:0] release_idx,

    // data pins
    output logic wdata_valid,
    output logic [DATA_W-1:0] wdata,
    output logic [STRB_W-1:0] wmask,
    output logic [HALVES-1:0] wpoison
);

  localparam int WL_SLOTS = 32;

  // the delay line reads the data buffer wl - 1 cycles after the pick, so
  // the data reaches the pins wl cycles after the command
  logic [WL_SLOTS-1:0] wpipe_valid;
  logic [IDX_W-1:0] wpipe_idx[WL_SLOTS];
  logic [$clog2(WL_SLOTS)-1:0] wpipe_slot;
  logic wdata_stage;
  logic [DATA_W-1:0] wbuf_data;
  logic [STRB_W-1:0] wbuf_mask;
  logic [HALVES-1:0] wbuf_poison;

  assign wpipe_slot  = $clog2(WL_SLOTS)'(wl - 8'd2);
  assign release_en  = wpipe_valid[0];
  assign release_idx = wpipe_idx[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wpipe_valid <= '0;
      wdata_stage <= 1'b0;
      wdata_valid <= 1'b0;
    end else begin
      wpipe_valid <= wpipe_valid >> 1;
      if (issue) wpipe_valid[wpipe_slot] <= 1'b1;
      wdata_stage <= wpipe_valid[0];
      wdata_valid <= wdata_stage;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < WL_SLOTS - 1; s++) wpipe_idx[s] <= wpipe_idx[s+1];
    wpipe_idx[WL_SLOTS-1] <= '0;
    if (issue) wpipe_idx[wpipe_slot] <= issue_idx;
  end

  // The data pins are zeroed between writes instead of holding the buffer's
  // read register, which is unknown until the first write is sent.
  always_ff @(posedge clk) begin
    if (!rst_n || !wdata_stage) begin
      wdata   <= '0;
      wmask   <= '0;
      wpoison <= '0;
    end else begin
      wdata   <= wbuf_data;
      wmask   <= wbuf_mask;
      wpoison <= wbuf_poison;
    end
  end

  // the byte mask and poison flags are kept beside the data
  glg_sram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(HALVES + STRB_W + DATA_W)
  ) u_write_data (
      .clk(clk),
      .wr_en(alloc),
      .wr_addr(alloc_idx),
      .wr_data({alloc_poison, alloc_mask, alloc_data}),
      .rd_en(wpipe_valid[0]),
      .rd_addr(wpipe_idx[0]),
      .rd_data({wbuf_poison, wbuf_mask, wbuf_data})
  );

endmodule
