module glg_mshr_apply
  import glg_pkg::*;
  import glg_cache_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // the response address and sector are used by the caller
    input target_t target,
    /* verilator lint_on UNUSEDSIGNAL */
    input fill_sector_t old_sector,
    output fill_sector_t new_sector,
    output logic err,
    output logic [BUSER_W-1:0] old_value
);

  localparam logic [STRB_W-1:0] WORD_STRB = STRB_W'(4'hF);
  localparam logic [STRB_W-1:0] DWORD_STRB = STRB_W'(8'hFF);

  logic atomic;
  logic [GRANULES-1:0] full;
  logic [GRANULES-1:0] touched;
  logic [SECTOR_LOG2-1:0] offset;
  logic bad_strb;
  logic [GRANULES-1:0] operand;
  logic [GRANULES-1:0] modify;
  logic [DATA_W-1:0] merged;
  logic [DATA_W-1:0] amo_sector;
  logic [BUSER_W-1:0] amo_old;
  logic amo_malformed;

  assign atomic = target.kind == REQ_ATOMIC;

  for (genvar g = 0; g < GRANULES; g++) begin : g_strb
    assign full[g] = &target.strb[g*GRANULE_BYTES+:GRANULE_BYTES];
    assign touched[g] = |target.strb[g*GRANULE_BYTES+:GRANULE_BYTES];
  end

  // operand position from the lowest strobe, as in the bank
  always_comb begin
    offset = '0;
    for (int i = STRB_W - 1; i >= 0; i--) begin
      if (target.strb[i]) begin
        offset = SECTOR_LOG2'(i);
      end
    end
  end

  assign bad_strb = target.strb != ((target.amo_dword ? DWORD_STRB : WORD_STRB) << offset);
  assign operand = target.amo_dword ? (GRANULES'(2'b11) << {offset[SECTOR_LOG2-1:3], 1'b0})
                                    : (GRANULES'(1'b1) << offset[SECTOR_LOG2-1:2]);

  glg_amo_alu u_alu (
      .op(target.amo),
      .dword(target.amo_dword),
      .offset(offset),
      .wdata(target.data),
      .old_sector(old_sector.data),
      .new_sector(amo_sector),
      .old_value(amo_old),
      .malformed(amo_malformed)
  );

  for (genvar b = 0; b < STRB_W; b++) begin : g_merge
    assign merged[b*8+:8] = target.strb[b] ? target.data[b*8+:8] : old_sector.data[b*8+:8];
  end

  // a partial write or atomic to a poisoned granule changes nothing
  always_comb begin
    err = 1'b0;
    modify = '0;
    unique case (target.kind)
      REQ_READ: err = old_sector.poison != '0;
      REQ_WRITE: begin
        err = (touched & ~full & old_sector.poison) != '0;
        modify = err ? '0 : touched;
      end
      default: begin
        err = amo_malformed || bad_strb || (operand & old_sector.poison) != '0;
        modify = err ? '0 : operand;
      end
    endcase
  end

  for (genvar g = 0; g < GRANULES; g++) begin : g_out
    assign new_sector.data[g*GRANULE_W+:GRANULE_W] =
        !modify[g] ? old_sector.data[g*GRANULE_W+:GRANULE_W]
      : atomic ? amo_sector[g*GRANULE_W+:GRANULE_W]
      : merged[g*GRANULE_W+:GRANULE_W];
  end

  assign new_sector.poison = old_sector.poison & ~modify;
  assign old_value = (atomic && !err) ? amo_old : '0;

endmodule
