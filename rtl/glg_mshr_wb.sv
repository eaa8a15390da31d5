module glg_mshr_wb
  import glg_pkg::*;
  import glg_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // entry created by the write stage with the victim of a miss or a walk step
    input logic alloc,
    input logic [WB_W-1:0] alloc_idx,
    input logic [LINE_W-1:0] alloc_line,
    input logic [LINE_SECTORS-1:0] alloc_need,
    input logic alloc_walk,

    // compare stage view, with the write stage applied
    output logic free_avail,
    output logic [WB_W-1:0] free_idx,
    input logic [LINE_W-1:0] look_line,
    input logic [SEC_W-1:0] look_sector,
    output logic pending,
    output logic walk_busy,

    // victim reads coming back from the quadrants
    input logic [QUADS-1:0] rd_valid,
    input bank_rd_t [QUADS-1:0] rd,

    // writes toward the dram scheduler
    output logic  out_valid,
    output dreq_t out_req,
    input  logic  out_ready
);

  typedef logic [LINE_SECTORS-1:0] sec_mask_t;

  logic [WBS-1:0] valid;
  logic [WBS-1:0][LINE_W-1:0] line;
  sec_mask_t [WBS-1:0] need;
  sec_mask_t [WBS-1:0] have;
  logic [WBS-1:0] walk;
  logic [WBS-1:0] valid_view;

  always_comb begin
    free_idx = '0;
    for (int e = 0; e < WBS; e++) begin
      valid_view[e] = valid[e] || (alloc && alloc_idx == WB_W'(e));
    end
    for (int e = WBS - 1; e >= 0; e--) begin
      if (!valid_view[e]) begin
        free_idx = WB_W'(e);
      end
    end
  end

  assign free_avail = valid_view != '1;
  assign walk_busy  = (valid & walk) != '0 || (alloc && alloc_walk);

  always_comb begin
    pending = alloc && alloc_line == look_line && alloc_need[look_sector];
    for (int e = 0; e < WBS; e++) begin
      if (valid[e] && line[e] == look_line && need[e][look_sector]) begin
        pending = 1'b1;
      end
    end
  end

  // Sector data sits in RAM, so the next sector is picked, oldest index first, a cycle
  // before it reaches the output register. The sector held there is not picked again.
  logic pick_valid;
  logic [WB_W-1:0] pick_entry;
  logic [SEC_W-1:0] pick_sector;
  logic [QUAD_W-1:0] pick_quad;
  logic load;
  logic [WB_W-1:0] out_entry;
  logic [SEC_W-1:0] out_sector;
  logic [QUAD_W-1:0] out_quad;
  logic out_fire;
  logic [WBS-1:0][LINE_SECTORS-1:0] held;

  always_comb begin
    held = '0;
    held[out_entry][out_sector] = out_valid;
  end

  always_comb begin
    pick_valid  = 1'b0;
    pick_entry  = '0;
    pick_sector = '0;
    for (int e = WBS - 1; e >= 0; e--) begin
      for (int s = LINE_SECTORS - 1; s >= 0; s--) begin
        if (valid[e] && need[e][s] && have[e][s] && !held[e][s]) begin
          pick_valid  = 1'b1;
          pick_entry  = WB_W'(e);
          pick_sector = SEC_W'(s);
        end
      end
    end
  end

  assign pick_quad = pick_sector ^ line[pick_entry][QUAD_W-1:0];
  assign load = pick_valid && (!out_valid || out_ready);
  assign out_fire = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_entry  <= '0;
      out_sector <= '0;
      out_quad   <= '0;
    end else begin
      if (load) begin
        out_valid  <= 1'b1;
        out_entry  <= pick_entry;
        out_sector <= pick_sector;
        out_quad   <= pick_quad;
      end else if (out_fire) begin
        out_valid <= 1'b0;
      end
    end
  end

  // Quadrant q holds sector q ^ set of every line, so each quadrant returns one sector
  // of an entry and writes a RAM of its own. A sector is picked only after its have bit
  // is set, which is after its RAM write.
  logic [QUADS-1:0][HALVES+DATA_W-1:0] sector_q;

  for (genvar q = 0; q < QUADS; q++) begin : g_data
    glg_sram_1r1w #(
        .DEPTH(WBS),
        .WIDTH(HALVES + DATA_W)
    ) u_data (
        .clk(clk),
        .wr_en(rd_valid[q]),
        .wr_addr(rd[q].src.tag[SEC_W+:WB_W]),
        .wr_data({rd[q].poison, rd[q].data}),
        .rd_en(load && pick_quad == QUAD_W'($unsigned(q))),
        .rd_addr(pick_entry),
        .rd_data(sector_q[q])
    );
  end

  assign out_req.write = 1'b1;
  assign out_req.dsec = {line[out_entry], out_sector};
  assign out_req.tag = '0;
  assign out_req.mask = '1;
  assign out_req.poison = sector_q[out_quad][DATA_W+:HALVES];
  assign out_req.data = sector_q[out_quad][DATA_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      need  <= '0;
      have  <= '0;
    end else begin
      for (int e = 0; e < WBS; e++) begin
        if (alloc && alloc_idx == WB_W'(e)) begin
          valid[e] <= 1'b1;
          need[e]  <= alloc_need;
          have[e]  <= '0;
        end else begin
          for (int s = 0; s < LINE_SECTORS; s++) begin
            if (out_fire && out_entry == WB_W'(e) && out_sector == SEC_W'(s)) begin
              need[e][s] <= 1'b0;
              have[e][s] <= 1'b0;
            end
          end
          for (int q = 0; q < QUADS; q++) begin
            if (rd_valid[q] && rd[q].src.tag[SEC_W+:WB_W] == WB_W'(e)) begin
              have[e][rd[q].src.tag[SEC_W-1:0]] <= 1'b1;
            end
          end
          if (valid[e] && out_fire && out_entry == WB_W'(e)
              && (need[e] & ~(sec_mask_t'(1) << out_sector)) == '0) begin
            valid[e] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      line[alloc_idx] <= alloc_line;
      walk[alloc_idx] <= alloc_walk;
    end
  end

endmodule
