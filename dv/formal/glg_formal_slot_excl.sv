module glg_formal_slot_excl
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // modes and pulses
    input part_cfg_t part_cfg,
    input slot_entry_t [SLOT_ENTRIES-1:0] slots,
    input logic chirp_start,
    input logic frame_start,

    // best-effort and reserved traffic
    input logic [QUADS-1:0] lane_valid,
    input sreq_t [QUADS-1:0] lane_req,
    input logic [SLICES*QUADS-1:0] cache_valid,
    input sreq_t [SLICES*QUADS-1:0] cache_req,
    input logic [QUADS-1:0] rsv_valid,
    input rsv_req_t [QUADS-1:0] rsv_req,
    input logic [QUADS-1:0] rrsp_ready,
    input logic [QUADS-1:0] wrsp_ready,

    // data array side
    input logic [QUADS-1:0] bank_rd_valid,
    input bank_rd_t [QUADS-1:0] bank_rd,
    input logic [QUADS-1:0] bank_ack_valid,
    input bank_ack_t [QUADS-1:0] bank_ack,
    input logic [QUADS-1:0] bank_rsv_rd_valid,
    input rsv_rsp_t [QUADS-1:0] bank_rsv_rd,
    input logic [QUADS-1:0] bank_rmw_busy,
    input logic [QUADS-1:0][ROW_W-1:0] bank_rmw_row,
    input logic [QUADS-1:0] bank_rmw_wr_ready,
    input logic [QUADS-1:0] bank_scrub_valid,
    input logic [QUADS-1:0][ROW_W-1:0] bank_scrub_row,
    input logic bank_init_done
);

  // a reserved lane request is one cycle ahead of its bank cycle, so the grant
  // naming that bank cycle left the scheduler GRANT_LEAD - 1 cycles earlier
  localparam int AGE = GRANT_LEAD - 1;

  glg_cfg_if cfg ();
  glg_bank_if bank ();
  glg_sreq_if lane[QUADS] ();
  glg_sreq_if cache[SLICES*QUADS] ();
  glg_rsv_lane_if rsv[QUADS] ();
  glg_rsv_rsp_if rsv_rsp[QUADS] ();
  glg_rrsp_if rrsp[QUADS] ();
  glg_wrsp_if wrsp[QUADS] ();

  always_comb begin
    cfg.part = '0;
    cfg.part_prev = '0;
    cfg.slots = '0;
    cfg.part[0] = part_cfg;
    cfg.slots[0] = slots;
  end

  assign cfg.port = '0;
  assign cfg.frame_parity = 1'b0;
  assign cfg.dram_enable = '0;
  assign cfg.dram_timing = '0;
  assign cfg.scrub_interval = '0;
  assign cfg.ecc_single_mask = 1'b0;

  for (genvar i = 0; i < SLICES * QUADS; i++) begin : g_cache
    assign cache[i].valid = cache_valid[i];
    assign cache[i].req   = cache_req[i];
  end

  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    assign lane[q].valid = lane_valid[q];
    assign lane[q].req = lane_req[q];
    assign rsv[q].valid = rsv_valid[q];
    assign rsv[q].req = rsv_req[q];
    assign rrsp[q].ready = rrsp_ready[q];
    assign wrsp[q].ready = wrsp_ready[q];
  end

  assign bank.rd_valid = bank_rd_valid;
  assign bank.rd = bank_rd;
  assign bank.ack_valid = bank_ack_valid;
  assign bank.ack = bank_ack;
  assign bank.rsv_rd_valid = bank_rsv_rd_valid;
  assign bank.rsv_rd = bank_rsv_rd;
  assign bank.rmw_busy = bank_rmw_busy;
  assign bank.rmw_row = bank_rmw_row;
  assign bank.rmw_wr_ready = bank_rmw_wr_ready;
  assign bank.scrub_valid = bank_scrub_valid;
  assign bank.scrub_row = bank_scrub_row;
  assign bank.init_done = bank_init_done;

  // units under proof
  grant_t grant;
  grant_t local_grant;
  logic [NUM_PORTS-1:0] owns_any;
  logic full_table;
  logic sched_error;
  logic parity_error;
  logic [SLICES-1:0][QUADS-1:0] int_rd_valid;
  bank_rd_t [QUADS-1:0] int_rd;
  logic [SLICES-1:0][QUADS-1:0] int_ack_valid;
  bank_ack_t [QUADS-1:0] int_ack;
  logic arb_error;

  glg_slot_sched #(
      .PART(0)
  ) u_slot_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .chirp_start(chirp_start),
      .frame_start(frame_start),
      .test('0),
      .grant(grant),
      .owns_any(owns_any),
      .local_grant(local_grant),
      .full_table(full_table),
      .sched_error(sched_error),
      .parity_error(parity_error)
  );

  glg_be_arb u_be_arb (
      .clk(clk),
      .rst_n(rst_n),
      .lane(lane),
      .cache_req(cache),
      .held_ways(),
      .rsv(rsv),
      .rsv_rsp(rsv_rsp),
      .local_grant(local_grant),
      .bank(bank),
      .rrsp(rrsp),
      .wrsp(wrsp),
      .int_rd_valid(int_rd_valid),
      .int_rd(int_rd),
      .int_ack_valid(int_ack_valid),
      .int_ack(int_ack),
      .test('0),
      .arb_error(arb_error)
  );

  // owners of the bank cycle that the lanes and commands now address
  logic [AGE-1:0][QUADS-1:0] owned_history;
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_history <= '0;
      checking <= 1'b1;
    end else begin
      owned_history <= {owned_history[AGE-2:0], grant.valid};
    end
  end

  // table entries carry correct check bits
  always_comb begin
    for (int e = 0; e < SLOT_ENTRIES; e++) begin
      assume (slot_entry_ok(slots[e], SLOT_IDX_W'(e)));
    end
  end

  // reserved lanes only on bank cycles that have an owner
  always_comb begin
    if (checking && rst_n) begin
      assume ((rsv_valid & ~owned_history[AGE-1]) == '0);
    end
  end

  // proved
  always_comb begin
    if (checking && rst_n) begin
      assert ((bank.cmd_valid & owned_history[AGE-1]) == '0);
      assert ((bank.cmd_valid & bank.rsv_valid) == '0);
    end
  end

  // reachability
  always_comb begin
    if (checking && rst_n) begin
      cover (bank.cmd_valid[0] && bank.rsv_valid[1]);
      cover (bank.cmd_valid[2] && owned_history[AGE-1][3] && !bank.rsv_valid[3]);
    end
  end

endmodule
