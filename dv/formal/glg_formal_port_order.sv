module glg_formal_port_order
  import glg_pkg::*;
#(
    parameter int unsigned N = 4,
    localparam int IDX_W = $clog2(N),
    localparam int WAIT_W = $clog2(N + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic alloc,
    input logic [ID_W-1:0] alloc_id,
    input logic [N-1:0] done,
    input logic sel_ready
);

  logic alloc_ready;
  logic [IDX_W-1:0] alloc_idx;
  logic sel_valid;
  logic [IDX_W-1:0] sel_idx;
  logic [ID_W-1:0] sel_id;
  logic idle;

  glg_port_order #(
      .N(N)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc),
      .alloc_id(alloc_id),
      .alloc_ready(alloc_ready),
      .alloc_idx(alloc_idx),
      .done(done),
      .sel_valid(sel_valid),
      .sel_ready(sel_ready),
      .sel_idx(sel_idx),
      .sel_id(sel_id),
      .idle(idle)
  );

  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checking <= 1'b1;
    end
  end

  // reference: entries in use, their ids and their allocation order
  logic alloc_fire;
  logic sel_fire;
  logic [N-1:0] in_use;
  logic [N-1:0][ID_W-1:0] entry_id;
  logic [N-1:0][N-1:0] older;
  logic [N-1:0] eligible;
  logic [N-1:0][WAIT_W-1:0] passed;

  assign alloc_fire = alloc && alloc_ready;
  assign sel_fire   = sel_valid && sel_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
      older  <= '0;
    end else begin
      if (sel_fire) begin
        in_use[sel_idx] <= 1'b0;
      end
      if (alloc_fire) begin
        in_use[alloc_idx]   <= 1'b1;
        entry_id[alloc_idx] <= alloc_id;
        for (int unsigned j = 0; j < N; j++) begin
          older[j][alloc_idx] <= in_use[j] && !(sel_fire && sel_idx == IDX_W'(j));
          older[alloc_idx][j] <= 1'b0;
        end
      end
    end
  end

  // an entry may respond once it is done and no older entry of its id is waiting
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      eligible[i] = in_use[i] && done[i];
      for (int unsigned j = 0; j < N; j++) begin
        if (in_use[j] && older[j][i] && entry_id[j] == entry_id[i]) begin
          eligible[i] = 1'b0;
        end
      end
    end
  end

  // responses that went ahead of an eligible entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!eligible[i] || (sel_fire && sel_idx == IDX_W'(i))) begin
          passed[i] <= '0;
        end else if (sel_fire && passed[i] != WAIT_W'(N)) begin
          passed[i] <= passed[i] + 1'b1;
        end
      end
    end
  end

  // The table only compares ids for equality, so N distinct values cover every pattern of
  // equal and different ids among its N entries.
  always_comb begin
    if (checking && rst_n) begin
      assume (32'(alloc_id) < N);
    end
  end

  // proved
  always_comb begin
    if (checking && rst_n) begin
      // nothing duplicated or lost
      assert (!alloc_fire || !in_use[alloc_idx]);
      assert (alloc_ready == ($countones(in_use) < N));
      assert (idle == (in_use == '0));

      // per-id order, and the id returned is the one allocated
      assert (sel_valid == (eligible != '0));
      assert (!sel_valid || (eligible[sel_idx] && sel_id == entry_id[sel_idx]));

      // an eligible entry is passed by fewer than N responses
      for (int unsigned i = 0; i < N; i++) begin
        assert (32'(passed[i]) < N);
      end
    end
  end

  // induction invariants: the unit's chains, free list and arbiter against the reference
  logic [N-1:0] has_older;
  logic [N-1:0] has_younger;
  logic [IDX_W-1:0] start;
  logic [N-1:0] start_mask;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      has_older[i]   = 1'b0;
      has_younger[i] = 1'b0;
      for (int unsigned j = 0; j < N; j++) begin
        if (in_use[j] && entry_id[j] == entry_id[i]) begin
          has_older[i] |= older[j][i];
          has_younger[i] |= older[i][j];
        end
      end
    end
    start = '0;
    for (int k = N - 1; k >= 0; k--) begin
      if (u_order.u_arb.mask[k]) begin
        start = IDX_W'(k);
      end
    end
    start_mask = ~((N'(1) << start) - 1'b1);
  end

  always_comb begin
    if (checking && rst_n) begin
      assert (u_order.valid == in_use);
      assert (u_order.u_arb.mask == '0 || u_order.u_arb.mask == start_mask);
      assert (u_order.u_free.free == ~in_use);
      for (int unsigned i = 0; i < N; i++) begin
        assert (!older[i][i]);
        assert (!in_use[i] || 32'(passed[i]) + 32'(IDX_W'(i - start)) < N || passed[i] == '0);
        if (in_use[i]) begin
          assert (u_order.id[i] == entry_id[i]);
          assert (u_order.pred_valid[i] == has_older[i]);
          assert (u_order.tail[i] == !has_younger[i]);
          if (u_order.pred_valid[i]) begin
            assert (in_use[u_order.pred[i]] && older[u_order.pred[i]][i]
                    && entry_id[u_order.pred[i]] == entry_id[i]);
          end
          for (int unsigned j = 0; j < N; j++) begin
            if (in_use[j] && j != i) begin
              assert (older[i][j] != older[j][i]);
              if (u_order.pred_valid[i] && entry_id[j] == entry_id[i] && older[j][i]) begin
                assert (j == 32'(u_order.pred[i]) || older[j][u_order.pred[i]]);
              end
              for (int unsigned k = 0; k < N; k++) begin
                if (in_use[k] && older[i][j] && older[j][k]) begin
                  assert (older[i][k]);
                end
              end
            end
          end
        end
      end
    end
  end

  // reachability
  always_comb begin
    if (checking && rst_n) begin
      cover (in_use == '1 && sel_fire);
      cover (sel_fire && alloc_fire && alloc_id == sel_id);
      cover (sel_fire && older[0][1] && older[1][2] && older[2][3]
             && entry_id[0] == entry_id[3] && sel_idx == IDX_W'(3) && !in_use[0]);
      cover (32'(passed[0]) == N - 1);
    end
  end

endmodule
