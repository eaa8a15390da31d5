module tb_cube_map
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // active and previous modes, frame parity
    input part_cfg_t [NUM_PARTS-1:0] cfg_part,
    input part_cfg_t [NUM_PARTS-1:0] cfg_part_prev,
    input logic cfg_frame_parity,

    input logic in_valid,
    input logic [ADDR_W-1:0] in_addr,
    input logic in_epoch,

    output logic out_valid,
    output logic out_decerr,
    output logic out_dram,
    output logic out_comp,
    output logic out_half,
    output logic out_elem8,
    output logic [PART_W-1:0] out_part,
    output logic [SLICE_W-1:0] out_slice,
    output logic [QUAD_W-1:0] out_quad,
    output logic [ROW_W-1:0] out_row,
    output logic [DSEC_W-1:0] out_dsec,

    // build size, for the testbench
    output logic [7:0] num_parts,
    output logic [7:0] row_w
);

  glg_cfg_if cfg ();
  map_t out;

  assign cfg.part = cfg_part;
  assign cfg.part_prev = cfg_part_prev;
  assign cfg.frame_parity = cfg_frame_parity;
  assign cfg.slots = '0;
  assign cfg.port = '0;
  assign cfg.dram_enable = '0;
  assign cfg.dram_timing = '0;
  assign cfg.scrub_interval = '0;
  assign cfg.ecc_single_mask = 1'b0;

  glg_cube_map u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .in_valid(in_valid),
      .in_addr(in_addr),
      .in_epoch(in_epoch),
      .out_valid(out_valid),
      .out(out)
  );

  assign out_decerr = out.decerr;
  assign out_dram = out.dram;
  assign out_comp = out.comp;
  assign out_half = out.half;
  assign out_elem8 = out.elem8;
  assign out_part = out.part;
  assign out_slice = out.slice;
  assign out_quad = out.quad;
  assign out_row = out.row;
  assign out_dsec = out.dsec;
  assign num_parts = 8'(NUM_PARTS);
  assign row_w = 8'(ROW_W);

endmodule
