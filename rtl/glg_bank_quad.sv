module glg_bank_quad
  import glg_pkg::*;
#(
    parameter int PART = 0,
    parameter int QUAD = 0,
    localparam int BANKS = QROW_W / BANK_W,
    localparam int BANK_GRANULES = BANK_W / CODE_W
) (
    input logic clk,
    input logic rst_n,

    // zero-fill and scrub pacing
    input logic init_busy,
    input logic [ROW_W-1:0] init_row,
    input logic scrub_tick,

    // commands for the next bank cycle
    input logic cmd_valid,
    input bank_cmd_t cmd,
    input logic rsv_valid,
    input rsv_req_t rsv,

    // results
    output logic rd_valid,
    output bank_rd_t rd,
    output logic ack_valid,
    output bank_ack_t ack,
    output logic rsv_rd_valid,
    output rsv_rsp_t rsv_rd,

    // read-merge-write and scrub
    output logic rmw_busy,
    output logic [ROW_W-1:0] rmw_row,
    output logic rmw_wr_ready,
    output logic scrub_valid,
    output logic [ROW_W-1:0] scrub_row,

    // atomic lane in glg_aou
    output logic amo_load,
    output amo_op_e amo_op,
    output logic amo_dword,
    output logic [SECTOR_LOG2-1:0] amo_offset,
    output logic [DATA_W-1:0] amo_wdata,
    output logic [DATA_W-1:0] amo_old_sector,
    input logic [DATA_W-1:0] amo_new_sector,
    input logic [BUSER_W-1:0] amo_old_value,
    input logic amo_malformed,

    // ecc events
    output logic evt_valid,
    output logic evt_single,
    output logic evt_double,
    output logic [ADDR_W-1:0] evt_addr,

    // owner of the next bank cycle, checked against every access once the zero-fill is over
    input logic owner_valid,
    input logic [PORT_W-1:0] owner_port,
    input logic owner_check,
    input logic owner_test,
    output logic owner_error
);

  typedef enum logic [1:0] {
    RMW_IDLE,
    RMW_READ,
    RMW_DECODE,
    RMW_HOLD
  } rmw_phase_e;

  localparam logic [STRB_W-1:0] WORD_STRB = STRB_W'(4'hF);
  localparam logic [STRB_W-1:0] DWORD_STRB = STRB_W'(8'hFF);

  // command decode
  logic in_read;
  logic in_write;
  logic in_rmw;
  logic in_rmw_write;
  logic in_scrub;
  logic in_rsv_read;
  logic in_rsv_write;
  logic [GRANULES-1:0] cmd_full;
  logic [GRANULES-1:0] cmd_touched;
  logic [SECTOR_LOG2-1:0] cmd_offset;
  logic [GRANULES-1:0] cmd_operand;
  logic cmd_bad_strb;

  assign in_read = cmd_valid && cmd.op == BANK_READ;
  assign in_write = cmd_valid && cmd.op == BANK_WRITE;
  assign in_rmw = cmd_valid && cmd.op == BANK_RMW;
  assign in_rmw_write = cmd_valid && cmd.op == BANK_RMW_WRITE;
  assign in_scrub = in_rmw && cmd.amo == AMO_NONE && cmd.strb == '0;
  assign in_rsv_read = rsv_valid && !rsv.write;
  assign in_rsv_write = rsv_valid && rsv.write;

  for (genvar g = 0; g < GRANULES; g++) begin : g_strb
    assign cmd_full[g] = &cmd.strb[g*GRANULE_BYTES+:GRANULE_BYTES];
    assign cmd_touched[g] = |cmd.strb[g*GRANULE_BYTES+:GRANULE_BYTES];
  end

  // atomic operand from the lowest strobe
  always_comb begin
    cmd_offset = '0;
    for (int i = STRB_W - 1; i >= 0; i--) begin
      if (cmd.strb[i]) begin
        cmd_offset = SECTOR_LOG2'(i);
      end
    end
  end

  assign cmd_bad_strb = cmd.strb != ((cmd.amo_dword ? DWORD_STRB : WORD_STRB) << cmd_offset);
  assign cmd_operand = cmd.amo_dword ? (GRANULES'(2'b11) << {cmd_offset[SECTOR_LOG2-1:3], 1'b0})
                                     : (GRANULES'(1'b1) << cmd_offset[SECTOR_LOG2-1:2]);

  // rmw context
  rmw_phase_e phase;
  rmw_phase_e phase_next;
  src_t ctx_src;
  logic [ROW_W-1:0] ctx_row;
  logic ctx_atomic;
  logic ctx_scrub;
  amo_op_e ctx_amo;
  logic ctx_dword;
  logic [SECTOR_LOG2-1:0] ctx_offset;
  logic [STRB_W-1:0] ctx_strb;
  logic [DATA_W-1:0] ctx_data;
  logic [GRANULES-1:0] ctx_touched;
  logic [GRANULES-1:0] ctx_partial;
  logic [GRANULES-1:0] ctx_operand;
  logic ctx_bad_strb;

  always_comb begin
    phase_next = phase;
    unique case (phase)
      RMW_IDLE: if (in_rmw) phase_next = RMW_READ;
      RMW_READ: phase_next = RMW_DECODE;
      RMW_DECODE: phase_next = RMW_HOLD;
      RMW_HOLD: if (in_rmw_write) phase_next = RMW_IDLE;
      default: phase_next = RMW_IDLE;
    endcase
  end

  // the write may be picked from decode (atomics: from hold, after the alu result is registered)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= RMW_IDLE;
      rmw_wr_ready <= 1'b0;
    end else begin
      phase <= phase_next;
      rmw_wr_ready <= (phase_next == RMW_DECODE && !ctx_atomic) || phase_next == RMW_HOLD;
    end
  end

  always_ff @(posedge clk) begin
    if (in_rmw) begin
      ctx_src <= cmd.src;
      ctx_row <= cmd.row;
      ctx_atomic <= cmd.amo != AMO_NONE;
      ctx_scrub <= in_scrub;
      ctx_amo <= cmd.amo;
      ctx_dword <= cmd.amo_dword;
      ctx_offset <= cmd_offset;
      ctx_strb <= cmd.strb;
      ctx_data <= cmd.data;
      ctx_touched <= cmd_touched;
      ctx_partial <= cmd_touched & ~cmd_full;
      ctx_operand <= cmd_operand;
      ctx_bad_strb <= cmd_bad_strb;
    end
  end

  assign rmw_busy = phase != RMW_IDLE;
  assign rmw_row  = ctx_row;

  // access stage (bank cycle)
  logic a_rd;
  logic a_rsv_rd;
  logic a_ack;
  logic a_rmw_rd;
  logic [GRANULES-1:0] a_we;
  logic [GRANULES-1:0] a_absorb;
  logic [ROW_W-1:0] a_row;
  logic [DATA_W-1:0] a_data;
  logic [GRANULES-1:0] a_poison;
  src_t a_src;
  logic [PORT_W-1:0] a_port;
  logic a_err;
  logic [BUSER_W-1:0] a_old;

  // merged rmw write, computed in the cycle before the write
  logic [DATA_W-1:0] hold_data;
  logic [GRANULES-1:0] hold_poison;
  logic [GRANULES-1:0] hold_fix;
  logic [DATA_W-1:0] eff_data;
  logic [GRANULES-1:0] eff_poison;
  logic [GRANULES-1:0] eff_fix;
  logic [DATA_W-1:0] merge_data;
  logic [GRANULES-1:0] merge_modify;
  logic merge_err;
  logic [GRANULES-1:0] merge_we;
  logic [GRANULES-1:0] merge_poison;
  logic [BUSER_W-1:0] merge_old;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_rd <= 1'b0;
      a_rsv_rd <= 1'b0;
      a_ack <= 1'b0;
      a_rmw_rd <= 1'b0;
      a_we <= '0;
      a_absorb <= '0;
    end else if (init_busy) begin
      a_rd <= 1'b0;
      a_rsv_rd <= 1'b0;
      a_ack <= 1'b0;
      a_rmw_rd <= 1'b0;
      a_we <= '1;
      a_absorb <= '0;
    end else begin
      a_rd <= in_read;
      a_rsv_rd <= in_rsv_read;
      a_ack <= in_write || (in_rmw_write && !ctx_scrub);
      a_rmw_rd <= in_rmw;
      a_we <= in_rsv_write ? rsv.gmask : in_write ? cmd_full : in_rmw_write ? merge_we : '0;
      a_absorb <= (in_rsv_write && rmw_busy && rsv.row == ctx_row) ? rsv.gmask : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (init_busy) begin
      a_row <= init_row;
      a_data <= '0;
      a_poison <= '0;
    end else if (rsv_valid) begin
      a_row <= rsv.row;
      a_data <= rsv.data;
      a_poison <= '0;
    end else if (in_rmw_write) begin
      a_row <= ctx_row;
      a_data <= merge_data;
      a_poison <= merge_poison;
    end else begin
      a_row <= cmd.row;
      a_data <= cmd.data;
      a_poison <= in_write ? cmd_full & cmd.poison : '0;
    end
    a_src  <= in_rmw_write ? ctx_src : cmd.src;
    a_port <= rsv.port;
    a_err  <= in_rmw_write && merge_err;
    a_old  <= in_rmw_write ? merge_old : '0;
  end

  // sram, one macro column per bank
  logic [QROW_W-1:0] row_wdata;
  logic [QROW_W-1:0] row_rdata;
  logic a_en;

  assign a_en = a_rd || a_rsv_rd || a_rmw_rd || (a_we != '0);

  // poison code: zero data with every check bit set, which decodes as uncorrectable
  for (genvar g = 0; g < GRANULES; g++) begin : g_encode
    logic [CHECK_W-1:0] check;

    glg_ecc_enc u_enc (
        .data (a_data[g*GRANULE_W+:GRANULE_W]),
        .check(check)
    );

    assign row_wdata[g*CODE_W+:CODE_W] = a_poison[g] ? {{CHECK_W{1'b1}}, {GRANULE_W{1'b0}}}
                                                     : {check, a_data[g*GRANULE_W+:GRANULE_W]};
  end

  for (genvar j = 0; j < BANKS; j++) begin : g_bank
    glg_sram_1p #(
        .DEPTH(ROWS),
        .WIDTH(BANK_W),
        .SEGMENTS(BANK_GRANULES)
    ) u_sram (
        .clk(clk),
        .en(a_en),
        .we(a_we[j*BANK_GRANULES+:BANK_GRANULES]),
        .addr(a_row),
        .wdata(row_wdata[j*BANK_W+:BANK_W]),
        .rdata(row_rdata[j*BANK_W+:BANK_W])
    );
  end

  // decode stage
  logic d_rd;
  logic d_rsv_rd;
  logic d_ack;
  logic d_rmw_rd;
  logic [ROW_W-1:0] d_row;
  src_t d_src;
  logic [PORT_W-1:0] d_port;
  logic d_err;
  logic [BUSER_W-1:0] d_old;
  logic d_check;
  logic [DATA_W-1:0] dec_data;
  logic [GRANULES-1:0] dec_single;
  logic [GRANULES-1:0] dec_uncorrectable;
  logic [GRANULES-1:0] dec_poison_code;
  logic [GRANULES-1:0] dec_fresh;
  logic [DATA_W-1:0] clean_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_rd <= 1'b0;
      d_rsv_rd <= 1'b0;
      d_ack <= 1'b0;
      d_rmw_rd <= 1'b0;
    end else begin
      d_rd <= a_rd;
      d_rsv_rd <= a_rsv_rd;
      d_ack <= a_ack;
      d_rmw_rd <= a_rmw_rd;
    end
  end

  always_ff @(posedge clk) begin
    d_row  <= a_row;
    d_src  <= a_src;
    d_port <= a_port;
    d_err  <= a_err;
    d_old  <= a_old;
  end

  assign d_check = d_rd || d_rsv_rd || d_rmw_rd;

  for (genvar g = 0; g < GRANULES; g++) begin : g_decode
    glg_ecc_dec u_dec (
        .code(row_rdata[g*CODE_W+:CODE_W]),
        .data(dec_data[g*GRANULE_W+:GRANULE_W]),
        .single(dec_single[g]),
        .uncorrectable(dec_uncorrectable[g]),
        .poison_code(dec_poison_code[g])
    );

    assign clean_data[g*GRANULE_W+:GRANULE_W] = dec_uncorrectable[g] ? '0
                                                : dec_data[g*GRANULE_W+:GRANULE_W];
  end

  assign dec_fresh = dec_uncorrectable & ~dec_poison_code;

  // held row, which absorbs reserved writes to it as they are performed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_poison <= '0;
      hold_fix <= '0;
    end else begin
      for (int g = 0; g < GRANULES; g++) begin
        if (a_absorb[g]) begin
          hold_poison[g] <= 1'b0;
          hold_fix[g] <= 1'b0;
        end else if (d_rmw_rd) begin
          hold_poison[g] <= dec_uncorrectable[g];
          hold_fix[g] <= dec_single[g] || dec_fresh[g];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GRANULES; g++) begin
      if (a_absorb[g]) begin
        hold_data[g*GRANULE_W+:GRANULE_W] <= a_data[g*GRANULE_W+:GRANULE_W];
      end else if (d_rmw_rd) begin
        hold_data[g*GRANULE_W+:GRANULE_W] <= clean_data[g*GRANULE_W+:GRANULE_W];
      end
    end
  end

  for (genvar g = 0; g < GRANULES; g++) begin : g_effective
    assign eff_data[g*GRANULE_W+:GRANULE_W] = a_absorb[g] ? a_data[g*GRANULE_W+:GRANULE_W]
                                                           : hold_data[g*GRANULE_W+:GRANULE_W];
  end

  assign eff_poison = hold_poison & ~a_absorb;
  assign eff_fix = hold_fix & ~a_absorb;

  // atomic lane, recomputed every held cycle
  logic amo_poisoned;

  assign amo_load = phase == RMW_HOLD && ctx_atomic;
  assign amo_op = ctx_amo;
  assign amo_dword = ctx_dword;
  assign amo_offset = ctx_offset;
  assign amo_wdata = ctx_data;
  assign amo_old_sector = eff_data;

  always_ff @(posedge clk) begin
    if (amo_load) begin
      amo_poisoned <= |(ctx_operand & eff_poison);
    end
  end

  // merge
  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      merge_data[b*8+:8] = ctx_strb[b] ? ctx_data[b*8+:8] : eff_data[b*8+:8];
    end
    if (ctx_atomic) begin
      for (int g = 0; g < GRANULES; g++) begin
        if (ctx_operand[g]) begin
          merge_data[g*GRANULE_W+:GRANULE_W] = amo_new_sector[g*GRANULE_W+:GRANULE_W];
        end
      end
    end
  end

  // The alu result is registered, so an atomic operates on the row as it stood two bank cycles
  // before its write. A reserved write to an operand granule in the cycle between is not
  // rewritten and keeps its own data, which orders the atomic before it.
  assign merge_err = ctx_atomic ? (amo_malformed || ctx_bad_strb || amo_poisoned)
                                : |(ctx_partial & eff_poison);
  assign merge_modify = merge_err ? '0 : ctx_atomic ? (ctx_operand & ~a_absorb) : ctx_touched;
  assign merge_we = merge_modify | eff_fix;
  assign merge_poison = eff_poison & ~merge_modify;
  assign merge_old = (ctx_atomic && !merge_err) ? amo_old_value : '0;

  // output registers
  logic [DATA_W-1:0] r_data;
  logic [HALVES-1:0] r_poison;
  src_t r_src;
  logic [PORT_W-1:0] r_port;
  logic r_err;
  logic [BUSER_W-1:0] r_old;
  logic [$clog2(GRANULES)-1:0] first_error;
  logic [ROW_W+QUAD_W+SECTOR_LOG2-1:0] d_sector;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rsv_rd_valid <= 1'b0;
      ack_valid <= 1'b0;
      evt_valid <= 1'b0;
      evt_single <= 1'b0;
      evt_double <= 1'b0;
    end else begin
      rd_valid <= d_rd;
      rsv_rd_valid <= d_rsv_rd;
      ack_valid <= d_ack;
      evt_valid <= d_check && ((dec_single != '0) || (dec_fresh != '0));
      evt_single <= d_check && (dec_single != '0);
      evt_double <= d_check && (dec_fresh != '0);
    end
  end

  always_comb begin
    first_error = '0;
    for (int g = GRANULES - 1; g >= 0; g--) begin
      if (dec_single[g] || dec_fresh[g]) begin
        first_error = ($clog2(GRANULES))'(g);
      end
    end
  end

  assign d_sector = {d_row, d_row[QUAD_W-1:0] ^ QUAD_W'(QUAD), SECTOR_LOG2'(0)};

  always_ff @(posedge clk) begin
    r_data <= clean_data;
    r_poison <= poisoned_halves(dec_uncorrectable);
    r_src <= d_src;
    r_port <= d_port;
    r_err <= d_err;
    r_old <= d_old;
    evt_addr <= SCRATCH_BASE + (ADDR_W'(PART) << SCRATCH_WINDOW_LOG2) + ADDR_W'(d_sector)
              + ADDR_W'({first_error, 2'b00});
  end

  assign rd.src = r_src;
  assign rd.poison = r_poison;
  assign rd.data = r_data;
  assign rsv_rd.port = r_port;
  assign rsv_rd.poison = r_poison != '0;
  assign rsv_rd.data = r_data;
  assign ack.src = r_src;
  assign ack.err = r_err;
  assign ack.old = r_old;

  // background scrub
  logic scrub_pending;
  logic [ROW_W-1:0] scrub_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_pending <= 1'b0;
      scrub_ptr <= '0;
    end else if (in_scrub) begin
      scrub_pending <= 1'b0;
      scrub_ptr <= scrub_ptr + 1'b1;
    end else if (scrub_tick) begin
      scrub_pending <= 1'b1;
    end
  end

  assign scrub_valid = scrub_pending;
  assign scrub_row   = scrub_ptr;

  // ownership check: a reserved access by a port that does not own the bank cycle, or a
  // best-effort access in an owned one
  logic owner_fail_next;
  logic owner_access;
  logic owner_fail;
  logic owner_armed;
  logic owner_invert;

  assign owner_fail_next = (rsv_valid && !(owner_valid && owner_port == rsv.port))
                        || (cmd_valid && owner_valid);
  assign owner_invert = owner_armed || owner_test;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_access <= 1'b0;
      owner_fail <= 1'b0;
      owner_armed <= 1'b0;
      owner_error <= 1'b0;
    end else begin
      owner_access <= owner_check && (rsv_valid || cmd_valid);
      owner_fail <= owner_fail_next;
      owner_armed <= owner_invert && !owner_access;
      owner_error <= owner_access && (owner_fail ^ owner_invert);
    end
  end

endmodule
