module glg_cube_map
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    glg_cfg_if.unit cfg,
    input logic in_valid,
    input logic [ADDR_W-1:0] in_addr,
    input logic in_epoch,
    output logic out_valid,
    output map_t out
);

  // address fields
  localparam int WINDOW_LSB = 36;
  localparam int CUBE_INDEX_LSB = CUBE_WINDOW_LOG2;
  localparam int CUBE_PART_LSB = CUBE_WINDOW_LOG2 + 2;
  localparam int SEC_W = CUBE_WINDOW_LOG2 - SECTOR_LOG2;
  localparam int SHIFT_W = $clog2(SEC_W + 1);
  localparam int SCRATCH_SEC_W = SCRATCH_WINDOW_LOG2 - SECTOR_LOG2;
  localparam int PART_IDX_W = $clog2(NUM_PARTS);
  localparam int HI_W = ADDR_W - DRAM_TILE_LOG2;
  localparam int CHUNK_W = DRAM_LINEAR_LOG2 - DRAM_TILE_LOG2;
  localparam int TILE_OFS_W = DRAM_TILE_LOG2 - SECTOR_LOG2;
  localparam int CHUNK_GROUPS = (CHUNK_W + CHAN_IDX_W - 1) / CHAN_IDX_W;

  // cube coordinates and products
  localparam int COORD_W = 9;
  localparam int FIELD_W = 4;
  localparam logic [FIELD_W-1:0] BINS_PER_SECTOR_LOG2 = FIELD_W'(SECTOR_LOG2 - 2);
  localparam int RANGE_W = 8;
  localparam int CHAN_W = 8;
  localparam int MUL_A_W = 9;
  localparam int MUL_B_W = 9;
  localparam int MUL_W = MUL_A_W + MUL_B_W + 1;
  localparam int RN_LOG2_W = 4;
  localparam int DENSE_W = MUL_W + (1 << RN_LOG2_W) - 1;
  localparam int TILE_W = MUL_W + RANGE_W;
  localparam int END_W = 1 << RN_LOG2_W;
  localparam int CMP_W = 16;

  typedef enum logic [1:0] {
    WIN_LINEAR = 2'd0,
    WIN_SCRATCH = 2'd1,
    WIN_SRAM_CUBE = 2'd2,
    WIN_DRAM_CUBE = 2'd3
  } window_e;

  typedef enum logic [1:0] {
    ORDER_RANGE = 2'd0,
    ORDER_CHIRP = 2'd1,
    ORDER_CHAN  = 2'd2
  } order_e;

  if (DRAM_LINEAR_BASE != (ADDR_W'(WIN_LINEAR) << WINDOW_LSB)
      || SCRATCH_BASE != (ADDR_W'(WIN_SCRATCH) << WINDOW_LSB)
      || SRAM_CUBE_BASE != (ADDR_W'(WIN_SRAM_CUBE) << WINDOW_LSB)
      || DRAM_CUBE_BASE != (ADDR_W'(WIN_DRAM_CUBE) << WINDOW_LSB)) begin : g_window_check
    $error("window decode does not match the address map");
  end

  // quadrant skew of the sram cube
  function automatic logic [QUAD_W-1:0] skew_quad(
      logic [QUAD_W-1:0] n_low, logic [QUAD_W-1:0] c_low, logic [QUAD_W-1:0] v_low);
    return {n_low[0], n_low[1]} ^ c_low ^ v_low;
  endfunction

  function automatic logic [CHAN_IDX_W-1:0] channel_hash(logic [CHUNK_W-1:0] chunk_index);
    logic [CHUNK_GROUPS*CHAN_IDX_W-1:0] padded;
    logic [CHAN_IDX_W-1:0] folded;
    padded = (CHUNK_GROUPS * CHAN_IDX_W)'(chunk_index);
    folded = '0;
    for (int g = 0; g < CHUNK_GROUPS; g++) begin
      folded ^= padded[g*CHAN_IDX_W+:CHAN_IDX_W];
    end
    return folded;
  endfunction

  function automatic logic [COORD_W-1:0] field(logic [SEC_W-1:0] offset, logic [SHIFT_W-1:0] lsb,
                                               logic [FIELD_W-1:0] width);
    logic [COORD_W-1:0] mask;
    mask = ~({COORD_W{1'b1}} << width);
    return COORD_W'(offset >> lsb) & mask;
  endfunction

  function automatic logic [FIELD_W-1:0] ceil_log2_chans(logic [COORD_W-1:0] chans);
    logic [COORD_W-1:0] top;
    logic [FIELD_W-1:0] width;
    top   = chans - 1'b1;
    width = '0;
    for (int i = 0; i < COORD_W; i++) begin
      if (top[i]) width = FIELD_W'(i + 1);
    end
    return width;
  endfunction

  // stage 1: window, mode, coordinates
  window_e in_window;
  logic [PART_W-1:0] in_part;
  logic in_window_ok;
  logic use_active;
  logic [SPLIT_W-1:0] split;
  cube_cfg_t cube;
  order_e order;
  logic [SEC_W-1:0] sector;
  logic [FIELD_W-1:0] width_r;
  logic [FIELD_W-1:0] width_c;
  logic [FIELD_W-1:0] width_v;
  logic [FIELD_W-1:0] width_inner;
  logic [FIELD_W-1:0] width_middle;
  logic [FIELD_W-1:0] width_outer;
  logic [SHIFT_W-1:0] lsb_middle;
  logic [SHIFT_W-1:0] lsb_outer;
  logic [SHIFT_W-1:0] width_total;
  logic [COORD_W-1:0] field_inner;
  logic [COORD_W-1:0] field_middle;
  logic [COORD_W-1:0] field_outer;
  logic [COORD_W-1:0] coord_r;
  logic [COORD_W-1:0] coord_c;
  logic [COORD_W-1:0] coord_v;
  logic cube_ok;
  logic block_ok;
  logic [END_W-1:0] c_end;
  logic [END_W-1:0] v_end;
  logic [END_W-1:0] r_end;
  logic [RANGE_W-1:0] r_rel;
  logic [COORD_W-1:0] c_rel;
  logic [CHAN_W-1:0] v_rel;
  logic [SCRATCH_SEC_W-1:0] scratch_sector;
  logic [SCRATCH_SEC_W-3:0] scratch_row;
  logic [ROW_W:0] scratch_rows;
  logic [COORD_W-1:0] tile_c;
  logic [CHAN_W-1:0] tile_v;
  logic [RANGE_W-1:0] tile_r;
  logic [COORD_W:0] chans_round;
  logic [MUL_B_W-1:0] tiles_v;
  logic [TILE_OFS_W-1:0] tile_ofs;
  logic tile_r_fits;
  logic [FIELD_W-1:0] tile_r_shift;

  // byte offset is not part of the decode
  logic unused_offset;
  assign unused_offset = ^in_addr[SECTOR_LOG2-1:0];

  assign in_window = window_e'(in_addr[WINDOW_LSB+:2]);
  assign in_part = (in_window == WIN_SCRATCH) ? in_addr[SCRATCH_WINDOW_LOG2+:PART_W] :
      in_addr[CUBE_PART_LSB+:PART_W];

  always_comb begin
    unique case (in_window)
      WIN_LINEAR: in_window_ok = in_addr[ADDR_W-1:DRAM_LINEAR_LOG2] == '0;
      WIN_SCRATCH:
      in_window_ok = (in_addr[WINDOW_LSB-1:SCRATCH_WINDOW_LOG2] < (WINDOW_LSB - SCRATCH_WINDOW_LOG2)'(NUM_PARTS));
      default:
      in_window_ok = (in_addr[WINDOW_LSB-1:CUBE_PART_LSB] < (WINDOW_LSB - CUBE_PART_LSB)'(NUM_PARTS))
          && (in_addr[CUBE_INDEX_LSB+:2] != 2'd3);
    endcase
    if (in_addr[ADDR_W-1:WINDOW_LSB+2] != '0) in_window_ok = 1'b0;
  end

  // burst modes: the set active at the address handshake
  assign use_active = in_epoch == cfg.frame_parity;
  assign split = use_active ? cfg.part[in_part[PART_IDX_W-1:0]].split :
      cfg.part_prev[in_part[PART_IDX_W-1:0]].split;
  assign cube = use_active ? cfg.part[in_part[PART_IDX_W-1:0]].cube :
      cfg.part_prev[in_part[PART_IDX_W-1:0]].cube;
  assign order = order_e'(in_addr[CUBE_INDEX_LSB+:2]);
  assign sector = in_addr[CUBE_WINDOW_LOG2-1:SECTOR_LOG2];

  // field widths, innermost first
  assign width_r = cube.bins_log2 + FIELD_W'(cube.elem8) - BINS_PER_SECTOR_LOG2;
  assign width_c = cube.chirps_log2;
  assign width_v = ceil_log2_chans(cube.chans);

  always_comb begin
    unique case (order)
      ORDER_CHIRP: begin
        width_inner  = width_c;
        width_middle = width_r;
        width_outer  = width_v;
      end
      ORDER_CHAN: begin
        width_inner  = width_v;
        width_middle = width_r;
        width_outer  = width_c;
      end
      default: begin
        width_inner  = width_r;
        width_middle = width_v;
        width_outer  = width_c;
      end
    endcase
  end

  assign lsb_middle = SHIFT_W'(width_inner);
  assign lsb_outer = SHIFT_W'(width_inner) + SHIFT_W'(width_middle);
  assign width_total = lsb_outer + SHIFT_W'(width_outer);
  assign field_inner = field(sector, '0, width_inner);
  assign field_middle = field(sector, lsb_middle, width_middle);
  assign field_outer = field(sector, lsb_outer, width_outer);

  always_comb begin
    unique case (order)
      ORDER_CHIRP: begin
        coord_c = field_inner;
        coord_r = field_middle;
        coord_v = field_outer;
      end
      ORDER_CHAN: begin
        coord_v = field_inner;
        coord_r = field_middle;
        coord_c = field_outer;
      end
      default: begin
        coord_r = field_inner;
        coord_v = field_middle;
        coord_c = field_outer;
      end
    endcase
  end

  // bits above the fields must be zero, and the channel inside the cube
  assign cube_ok = ((sector >> width_total) == '0) && (coord_v < COORD_W'(cube.chans));

  // sram cube block, compared against its end to keep the subtract off the path
  assign r_end = END_W'(cube.blk_r0) + (END_W'(1) << cube.blk_rn_log2);
  assign c_end = END_W'(cube.blk_c0) + END_W'(cube.blk_cn);
  assign v_end = END_W'(cube.blk_v0) + END_W'(cube.blk_vn);
  assign block_ok = (coord_r >= COORD_W'(cube.blk_r0)) && (END_W'(coord_r) < r_end)
      && (coord_c >= COORD_W'(cube.blk_c0)) && (END_W'(coord_c) < c_end)
      && (coord_v >= COORD_W'(cube.blk_v0)) && (END_W'(coord_v) < v_end);
  assign r_rel = RANGE_W'(coord_r) - cube.blk_r0;
  assign c_rel = coord_c - COORD_W'(cube.blk_c0);
  assign v_rel = CHAN_W'(coord_v) - cube.blk_v0;

  // scratchpad window
  assign scratch_sector = in_addr[SCRATCH_WINDOW_LOG2-1:SECTOR_LOG2];
  assign scratch_row = scratch_sector[SCRATCH_SEC_W-1:2];
  assign scratch_rows = (ROW_W + 1)'(split) << SET_W;

  // dram cube tile
  assign tile_c = coord_c >> cube.tile_c_log2;
  assign tile_v = CHAN_W'(coord_v) >> cube.tile_v_log2;
  assign tile_r = RANGE_W'(coord_r) >> cube.tile_r_log2;
  assign chans_round = (COORD_W + 1)'(cube.chans) + ((COORD_W + 1)'(1) << cube.tile_v_log2) - 1'b1;
  assign tiles_v = MUL_B_W'(chans_round >> cube.tile_v_log2);
  assign tile_r_fits = {1'b0, cube.tile_r_log2} <= width_r;
  assign tile_r_shift = width_r - FIELD_W'(cube.tile_r_log2);

  always_comb begin
    logic [COORD_W-1:0] r_in_tile;
    logic [COORD_W-1:0] c_in_tile;
    logic [COORD_W-1:0] v_in_tile;
    logic [COORD_W+5:0] ofs;
    c_in_tile = coord_c & ~({COORD_W{1'b1}} << cube.tile_c_log2);
    v_in_tile = coord_v & ~({COORD_W{1'b1}} << cube.tile_v_log2);
    r_in_tile = coord_r & ~({COORD_W{1'b1}} << cube.tile_r_log2);
    ofs = (((COORD_W + 6)'(c_in_tile) << cube.tile_v_log2) | (COORD_W + 6)'(v_in_tile))
        << cube.tile_r_log2;
    ofs = ofs | (COORD_W + 6)'(r_in_tile);
    tile_ofs = ofs[TILE_OFS_W-1:0];
  end

  typedef struct packed {
    window_e window;
    logic decerr;
    logic comp;
    logic elem8;
    logic [PART_W-1:0] part;
    logic [RN_LOG2_W-1:0] shift;
    logic [RANGE_W-1:0] low;
    logic [QUAD_W-1:0] c_low;
    logic [QUAD_W-1:0] v_low;
    logic [ROW_W-1:0] row;
    logic [QUAD_W-1:0] quad;
    logic [ROW_W:0] rows;
    logic [HI_W-1:0] hi;
    logic [TILE_OFS_W-1:0] ofs;
  } carry_t;

  typedef struct packed {
    logic [MUL_A_W-1:0] a;
    logic [MUL_B_W-1:0] b;
    logic [CHAN_W-1:0]  c;
  } operands_t;

  carry_t s1_next;
  operands_t ops_next;
  operands_t s1_ops;
  carry_t s1;
  logic s1_valid;

  always_comb begin
    s1_next = '0;
    ops_next = '0;
    s1_next.window = in_window;
    s1_next.part = in_part;
    s1_next.rows = scratch_rows;
    s1_next.row = cube.base_row;
    s1_next.c_low = c_rel[QUAD_W-1:0];
    s1_next.v_low = v_rel[QUAD_W-1:0];
    unique case (in_window)
      WIN_LINEAR: begin
        s1_next.decerr = !in_window_ok;
        s1_next.hi = in_addr[ADDR_W-1:DRAM_TILE_LOG2];
        s1_next.ofs = in_addr[DRAM_TILE_LOG2-1:SECTOR_LOG2];
      end
      WIN_SCRATCH: begin
        s1_next.decerr = !in_window_ok || (CMP_W'(scratch_row) >= CMP_W'(scratch_rows));
        s1_next.row = ROW_W'(scratch_row);
        s1_next.quad = scratch_sector[QUAD_W-1:0] ^ scratch_row[QUAD_W-1:0];
      end
      WIN_SRAM_CUBE: begin
        s1_next.decerr = !in_window_ok || !cube_ok || !block_ok;
        ops_next.a = MUL_A_W'(c_rel);
        ops_next.b = cube.blk_vn;
        ops_next.c = v_rel;
        s1_next.shift = cube.blk_rn_log2;
        s1_next.low = r_rel;
      end
      default: begin
        s1_next.decerr = !in_window_ok || !cube_ok;
        s1_next.comp = cube.compress;
        s1_next.elem8 = cube.elem8;
        s1_next.hi = cube.dram_base;
        s1_next.ofs = tile_ofs;
        // a range tile wider than the cube makes RT zero, so every sector lands in tile 0
        if (tile_r_fits) begin
          ops_next.a = MUL_A_W'(tile_c);
          ops_next.b = tiles_v;
          ops_next.c = tile_v;
          s1_next.shift = tile_r_shift;
          s1_next.low = tile_r;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1 <= s1_next;
    s1_ops <= ops_next;
  end

  // stage 2: block or tile multiply
  carry_t s2;
  logic [MUL_W-1:0] s2_product;
  logic s2_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2 <= s1;
    s2_product <= MUL_W'(s1_ops.a) * MUL_W'(s1_ops.b) + MUL_W'(s1_ops.c);
  end

  // stage 3: row or dram address, channel hash. A compressed tile takes half a 2 KiB row:
  // tile T starts 1 KiB x T above the base, and offset u lies in half u[0] of sector u >> 1.
  logic [DENSE_W-1:0] dense;
  logic dense_over;
  logic [ROW_W:0] cube_row;
  logic [TILE_W-1:0] tile;
  logic [TILE_W-1:0] tile_rows;
  logic [TILE_OFS_W-1:0] sector_ofs;
  logic [HI_W:0] dram_hi;
  logic [CHUNK_W-1:0] chunk;
  logic [CHAN_IDX_W-1:0] channel;
  map_t out_next;

  assign dense = (DENSE_W'(s2_product) << s2.shift) | DENSE_W'(s2.low);
  assign dense_over = dense[DENSE_W-1:ROW_W+2] != '0;
  assign cube_row = (ROW_W + 1)'(s2.row) + (ROW_W + 1)'(dense[ROW_W+1:2]);
  assign tile = TILE_W'(dense);
  assign tile_rows = s2.comp ? tile >> 1 : tile;
  assign sector_ofs = s2.comp ? {tile[0], s2.ofs[TILE_OFS_W-1:1]} : s2.ofs;
  assign dram_hi = (s2.window == WIN_DRAM_CUBE) ? (HI_W + 1)'(s2.hi) + (HI_W + 1)'(tile_rows) :
      (HI_W + 1)'(s2.hi);
  assign chunk = dram_hi[CHUNK_W-1:0];
  assign channel = channel_hash(chunk);

  always_comb begin
    out_next = '0;
    out_next.decerr = s2.decerr;
    out_next.part = s2.part;
    unique case (s2.window)
      WIN_SCRATCH: begin
        out_next.row  = s2.row;
        out_next.quad = s2.quad;
      end
      WIN_SRAM_CUBE: begin
        out_next.decerr = s2.decerr || dense_over || (cube_row >= s2.rows);
        out_next.row = cube_row[ROW_W-1:0];
        out_next.quad = skew_quad(dense[QUAD_W-1:0], s2.c_low, s2.v_low);
      end
      default: begin
        out_next.decerr = s2.decerr || (dram_hi[HI_W:CHUNK_W] != '0);
        out_next.dram   = 1'b1;
        out_next.comp   = s2.comp;
        out_next.half   = s2.comp && s2.ofs[0];
        out_next.elem8  = s2.elem8;
        out_next.part   = PART_W'(channel >> SLICE_W);
        out_next.slice  = channel[SLICE_W-1:0];
        out_next.dsec   = {chunk[CHUNK_W-1:CHAN_IDX_W], sector_ofs};
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    out <= out_next;
  end

endmodule
