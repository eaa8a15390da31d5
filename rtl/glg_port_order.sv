module glg_port_order
  import glg_pkg::*;
#(
    parameter int unsigned N = 64,
    localparam int IDX_W = $clog2(N)
) (
    input logic clk,
    input logic rst_n,

    // new transaction, in AXI arrival order
    input logic alloc,
    input logic [ID_W-1:0] alloc_id,
    output logic alloc_ready,
    output logic [IDX_W-1:0] alloc_idx,

    // transactions ready to respond
    input logic [N-1:0] done,

    // next transaction to respond, oldest of its id
    output logic sel_valid,
    input logic sel_ready,
    output logic [IDX_W-1:0] sel_idx,
    output logic [ID_W-1:0] sel_id,

    output logic idle
);

  logic [N-1:0] valid;
  logic [N-1:0] tail;
  logic [N-1:0] pred_valid;
  logic [N-1:0][IDX_W-1:0] pred;
  logic [N-1:0][ID_W-1:0] id;

  logic [N-1:0] eligible;
  logic [N-1:0] gnt;
  logic [N-1:0] match;
  logic [IDX_W-1:0] match_idx;
  logic alloc_fire;
  logic sel_fire;
  logic list_all_free;

  // entry allocation
  glg_port_freelist #(
      .N(N)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .take(alloc_fire),
      .avail(alloc_ready),
      .head(alloc_idx),
      .give(sel_fire),
      .give_idx(sel_idx),
      .all_free(list_all_free)
  );

  assign alloc_fire = alloc && alloc_ready;
  assign idle = list_all_free;

  // selection among the heads of their id chains
  assign eligible = valid & done & ~pred_valid;
  assign sel_valid = eligible != '0;
  assign sel_fire = sel_valid && sel_ready;

  // the pointer is compared only where the arbiter has a lockstep copy
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N-1:0] arb_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  glg_rr_arb #(
      .N(N)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(eligible),
      .gnt(gnt),
      .advance(sel_fire),
      .mask(arb_mask)
  );

  always_comb begin
    sel_idx = '0;
    sel_id  = '0;
    for (int unsigned i = 0; i < N; i++) begin
      sel_idx |= gnt[i] ? IDX_W'(i) : '0;
      sel_id |= gnt[i] ? id[i] : '0;
    end
  end

  // youngest earlier transaction with the same id, unless it leaves now
  always_comb begin
    match_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      match[i] = valid[i] && tail[i] && id[i] == alloc_id && !(sel_fire && gnt[i]);
      match_idx |= match[i] ? IDX_W'(i) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      tail <= '0;
      pred_valid <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (sel_fire && gnt[i]) begin
          valid[i] <= 1'b0;
        end
        if (sel_fire && pred_valid[i] && pred[i] == sel_idx) begin
          pred_valid[i] <= 1'b0;
        end
        if (alloc_fire && match[i]) begin
          tail[i] <= 1'b0;
        end
      end
      if (alloc_fire) begin
        valid[alloc_idx] <= 1'b1;
        tail[alloc_idx] <= 1'b1;
        pred_valid[alloc_idx] <= match != '0;
      end
    end
  end

  // entry contents, read only while the entry is valid
  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      id[alloc_idx]   <= alloc_id;
      pred[alloc_idx] <= match_idx;
    end
  end

endmodule
