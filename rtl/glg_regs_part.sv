module glg_regs_part
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access, offset within the partition window, taken in the apb setup cycle
    input logic setup,
    input logic [10:2] setup_addr,
    input logic [REG_W-1:0] setup_wdata,
    input logic [REG_STRB_W-1:0] setup_wstrb,
    input logic write_en,
    output logic hit,
    output logic reject,
    output logic [REG_W-1:0] rdata,

    // frame start, apply only when armed
    input  logic frame_start,
    input  logic apply,
    input  logic handover_busy,
    output logic split_deferred,

    output part_cfg_t active,
    output part_cfg_t prev,
    output slot_entry_t [SLOT_ENTRIES-1:0] slots
);

  // parameter registers
  typedef enum logic [3:0] {
    REG_SPLIT = 4'd0,
    REG_CUBE0 = 4'd1,
    REG_CUBE1 = 4'd2,
    REG_CUBE2 = 4'd3,
    REG_CUBE3 = 4'd4,
    REG_BASE_ROW = 4'd5,
    REG_DRAM_BASE_LO = 4'd6,
    REG_DRAM_BASE_HI = 4'd7,
    REG_SLOT_CTRL = 4'd8,
    REG_WAY_MASK = 4'd9,
    REG_WAY_RATIO = 4'd10,
    REG_WAY_INTERVAL = 4'd11
  } part_reg_e;

  localparam int NUM_REGS = 12;
  localparam int TILE_LOG2_SUM = 6;

  localparam cube_cfg_t CUBE_RESET = '{
      bins_log2: 4'd7,
      chirps_log2: 4'd6,
      chans: 9'd4,
      elem8: 1'b0,
      compress: 1'b0,
      blk_r0: 8'd0,
      blk_rn_log2: 4'd4,
      blk_c0: 9'd0,
      blk_cn: 10'd64,
      blk_v0: 8'd0,
      blk_vn: 9'd4,
      base_row: '0,
      dram_base: '0,
      tile_r_log2: 3'd3,
      tile_c_log2: 3'd3,
      tile_v_log2: 3'd0
  };

  localparam part_cfg_t PART_RESET = '{
      split: 5'd16,
      cube: CUBE_RESET,
      slot_len_m1: 6'd63,
      slot_dur_m1: 8'd0,
      ratio_en: 1'b0,
      cpu_mask: 16'h00ff,
      acc_mask: 16'hff00,
      thr_low: 8'd32,
      thr_high: 8'd96,
      interval: 16'd1024
  };

  function automatic logic [REG_W-1:0] pack(part_cfg_t c, logic [3:0] field_index);
    logic [REG_W-1:0] word;
    word = '0;
    unique case (field_index)
      REG_SPLIT: word[SPLIT_W-1:0] = c.split;
      REG_CUBE0: begin
        word[3:0]  = c.cube.bins_log2;
        word[7:4]  = c.cube.chirps_log2;
        word[16:8] = c.cube.chans;
        word[20]   = c.cube.elem8;
        word[21]   = c.cube.compress;
      end
      REG_CUBE1: begin
        word[7:0]   = c.cube.blk_r0;
        word[11:8]  = c.cube.blk_rn_log2;
        word[24:16] = c.cube.blk_c0;
      end
      REG_CUBE2: begin
        word[9:0]   = c.cube.blk_cn;
        word[23:16] = c.cube.blk_v0;
      end
      REG_CUBE3: begin
        word[8:0]   = c.cube.blk_vn;
        word[18:16] = c.cube.tile_r_log2;
        word[22:20] = c.cube.tile_c_log2;
        word[26:24] = c.cube.tile_v_log2;
      end
      REG_BASE_ROW: word[ROW_W-1:0] = c.cube.base_row;
      REG_DRAM_BASE_LO: word[31:DRAM_TILE_LOG2] = c.cube.dram_base[31:DRAM_TILE_LOG2];
      REG_DRAM_BASE_HI: word[ADDR_W-33:0] = c.cube.dram_base[ADDR_W-1:32];
      REG_SLOT_CTRL: begin
        word[SLOT_IDX_W-1:0] = c.slot_len_m1;
        word[8+:SLOT_DUR_W]  = c.slot_dur_m1;
      end
      REG_WAY_MASK: begin
        word[15:0]  = c.cpu_mask;
        word[31:16] = c.acc_mask;
      end
      REG_WAY_RATIO: begin
        word[0] = c.ratio_en;
        word[15:8] = c.thr_low;
        word[23:16] = c.thr_high;
      end
      REG_WAY_INTERVAL: word[15:0] = c.interval;
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic part_cfg_t unpack(part_cfg_t c, logic [3:0] field_index,
                                       logic [REG_W-1:0] word);
    part_cfg_t next;
    next = c;
    unique case (field_index)
      REG_SPLIT: next.split = word[SPLIT_W-1:0];
      REG_CUBE0: begin
        next.cube.bins_log2 = word[3:0];
        next.cube.chirps_log2 = word[7:4];
        next.cube.chans = word[16:8];
        next.cube.elem8 = word[20];
        next.cube.compress = word[21];
      end
      REG_CUBE1: begin
        next.cube.blk_r0 = word[7:0];
        next.cube.blk_rn_log2 = word[11:8];
        next.cube.blk_c0 = word[24:16];
      end
      REG_CUBE2: begin
        next.cube.blk_cn = word[9:0];
        next.cube.blk_v0 = word[23:16];
      end
      REG_CUBE3: begin
        next.cube.blk_vn = word[8:0];
        next.cube.tile_r_log2 = word[18:16];
        next.cube.tile_c_log2 = word[22:20];
        next.cube.tile_v_log2 = word[26:24];
      end
      REG_BASE_ROW: next.cube.base_row = word[ROW_W-1:0];
      REG_DRAM_BASE_LO: next.cube.dram_base[31:DRAM_TILE_LOG2] = word[31:DRAM_TILE_LOG2];
      REG_DRAM_BASE_HI: next.cube.dram_base[ADDR_W-1:32] = word[ADDR_W-33:0];
      REG_SLOT_CTRL: begin
        next.slot_len_m1 = word[SLOT_IDX_W-1:0];
        next.slot_dur_m1 = word[8+:SLOT_DUR_W];
      end
      REG_WAY_MASK: begin
        next.cpu_mask = word[15:0];
        next.acc_mask = word[31:16];
      end
      REG_WAY_RATIO: begin
        next.ratio_en = word[0];
        next.thr_low  = word[15:8];
        next.thr_high = word[23:16];
      end
      REG_WAY_INTERVAL: next.interval = word[15:0];
      default: next = c;
    endcase
    return next;
  endfunction

  // software sees the valid and owner fields only, never the check bit
  function automatic logic [REG_W-1:0] pack_slot(logic [QUADS-1:0] valid,
                                                 logic [QUADS-1:0][PORT_W-1:0] owner);
    logic [REG_W-1:0] word;
    word = '0;
    for (int v = 0; v < QUADS; v++) begin
      word[8*v+:PORT_W] = owner[v];
      word[8*v+7] = valid[v];
    end
    return word;
  endfunction

  function automatic slot_entry_t unpack_slot(logic [REG_W-1:0] word,
                                              logic [SLOT_IDX_W-1:0] number);
    slot_entry_t e;
    for (int v = 0; v < QUADS; v++) begin
      e.owner[v] = word[8*v+:PORT_W];
      e.valid[v] = word[8*v+7];
    end
    e.check = slot_check(e, number);
    return e;
  endfunction

  // empty table, each entry with its check bit
  function automatic slot_entry_t [SLOT_ENTRIES-1:0] empty_slots();
    slot_entry_t [SLOT_ENTRIES-1:0] t;
    for (int e = 0; e < SLOT_ENTRIES; e++) begin
      t[e] = unpack_slot('0, SLOT_IDX_W'(e));
    end
    return t;
  endfunction

  localparam slot_entry_t [SLOT_ENTRIES-1:0] SLOTS_RESET = empty_slots();

  part_cfg_t shadow;
  slot_entry_t [SLOT_ENTRIES-1:0] shadow_slots;

  // access registered in the setup cycle, where apb already holds it stable, so that the slot
  // table read and the write checks start from flops
  logic [10:2] addr;
  logic [REG_W-1:0] wdata;
  logic [REG_STRB_W-1:0] wstrb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr  <= '0;
      wdata <= '0;
      wstrb <= '0;
    end else if (setup) begin
      addr  <= setup_addr;
      wdata <= setup_wdata;
      wstrb <= setup_wstrb;
    end
  end

  // decode
  logic is_active;
  logic is_slot;
  logic [3:0] index;
  logic [SLOT_IDX_W-1:0] entry;
  logic [REG_W-1:0] shadow_word;
  logic [REG_W-1:0] active_word;
  logic [REG_W-1:0] merged;

  assign is_active = addr[10];
  assign is_slot = addr[8];
  assign index = addr[5:2];
  assign entry = addr[7:2];

  assign hit = !addr[9] && (is_slot || (addr[7:6] == 2'd0 && index < 4'(NUM_REGS)));

  always_comb begin
    if (is_slot) begin
      shadow_word = pack_slot(shadow_slots[entry].valid, shadow_slots[entry].owner);
      active_word = pack_slot(slots[entry].valid, slots[entry].owner);
    end else begin
      shadow_word = pack(shadow, index);
      active_word = pack(active, index);
    end
  end

  assign rdata  = is_active ? active_word : shadow_word;

  assign merged = strobe_merge(shadow_word, wdata, wstrb);

  // value checks on the merged word
  logic split_ok;
  logic cube0_ok;
  logic tile_ok;
  logic legal;

  assign split_ok = !merged[0] && merged[7:0] <= 8'(WAYS);
  assign cube0_ok = merged[3:0] inside {[4'd7 : 4'd10]} && merged[7:4] inside {[4'd6 : 4'd9]}
      && merged[16:8] inside {[9'd1 : 9'd256]};
  assign tile_ok = {1'b0, merged[18:16]} + {1'b0, merged[22:20]} + {1'b0, merged[26:24]}
      == 4'(TILE_LOG2_SUM);

  always_comb begin
    unique case (index)
      REG_SPLIT: legal = split_ok;
      REG_CUBE0: legal = cube0_ok;
      REG_CUBE3: legal = tile_ok;
      default:   legal = 1'b1;
    endcase
  end

  assign reject = is_active || (!is_slot && !legal);

  // shadow set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= PART_RESET;
      shadow_slots <= SLOTS_RESET;
    end else if (write_en) begin
      if (is_slot) shadow_slots[entry] <= unpack_slot(merged, entry);
      else shadow <= unpack(shadow, index, merged);
    end
  end

  // Split in force. A frame start that meets a hand-over keeps the active split and holds
  // the new one for a later frame start. The cache takes the active split two cycles later
  // and starts no walk in between, so it never sees a split this decision kept back.
  logic pending;
  logic [SPLIT_W-1:0] pending_split;
  logic [SPLIT_W-1:0] wanted_split;
  logic shadow_differs;
  logic pending_differs;
  logic defer;
  part_cfg_t applied;

  // compares of flops only, which keeps apply three gates from split_deferred
  assign wanted_split = apply ? shadow.split : pending ? pending_split : active.split;
  assign shadow_differs = shadow.split != active.split;
  assign pending_differs = pending && pending_split != active.split;
  assign defer = handover_busy && (apply ? shadow_differs : pending_differs);
  assign split_deferred = frame_start && defer;

  always_comb begin
    applied = apply ? shadow : active;
    applied.split = defer ? active.split : wanted_split;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      pending_split <= '0;
    end else if (frame_start) begin
      pending <= defer;
      pending_split <= wanted_split;
    end
  end

  // active and previous sets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= PART_RESET;
      prev   <= PART_RESET;
      slots  <= SLOTS_RESET;
    end else if (frame_start) begin
      prev   <= active;
      active <= applied;
      if (apply) begin
        slots <= shadow_slots;
      end
    end
  end

endmodule
