module glg_tag_repl
  import glg_pkg::*;
  import glg_cache_pkg::*;
#(
    localparam int LEAVES = WAYS,
    localparam int LEVELS = WAY_W
) (
    input repl_t state,
    input logic accel,
    input logic [WAYS-1:0] candidates,
    output logic [WAY_W-1:0] victim,
    input logic touch,
    input logic [WAY_W-1:0] touch_way,
    output repl_t next_state
);

  // tree nodes in heap order; node n has children 2n+1 and 2n+2
  function automatic logic subtree_has(logic [WAYS-1:0] ways, int level, int index);
    int span;
    span = LEAVES >> level;
    return ((ways >> (index * span)) & ((WAYS'(1) << span) - 1)) != '0;
  endfunction

  // lru victim: the highest rank among the candidates
  logic [WAY_W-1:0] lru_victim;
  logic [WAY_W-1:0] lru_rank;
  logic lru_found;

  always_comb begin
    lru_victim = '0;
    lru_rank   = '0;
    lru_found  = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (candidates[w] && (!lru_found || state.rank[w] > lru_rank)) begin
        lru_victim = WAY_W'(w);
        lru_rank   = state.rank[w];
        lru_found  = 1'b1;
      end
    end
  end

  // plru victim: follow the tree, never into a subtree without candidates
  logic [WAY_W-1:0] plru_victim;

  always_comb begin
    int   node;
    int   index;
    logic go_right;
    node  = 0;
    index = 0;
    for (int level = 0; level < LEVELS; level++) begin
      if (!subtree_has(candidates, level + 1, 2 * index)) begin
        go_right = 1'b1;
      end else if (!subtree_has(candidates, level + 1, 2 * index + 1)) begin
        go_right = 1'b0;
      end else begin
        go_right = state.plru[node];
      end
      index = 2 * index + int'(go_right);
      node  = 2 * node + 1 + int'(go_right);
    end
    plru_victim = WAY_W'(index);
  end

  assign victim = accel ? plru_victim : lru_victim;

  // update: cpu touches move ranks, accelerator touches flip the tree
  always_comb begin
    int   node;
    logic right;
    node = 0;
    right = 1'b0;
    next_state = state;
    if (touch && !accel) begin
      for (int w = 0; w < WAYS; w++) begin
        if (state.rank[w] < state.rank[touch_way]) begin
          next_state.rank[w] = state.rank[w] + 1'b1;
        end
      end
      next_state.rank[touch_way] = '0;
    end
    if (touch && accel) begin
      node = 0;
      for (int level = 0; level < LEVELS; level++) begin
        right = touch_way[LEVELS-1-level];
        next_state.plru[node] = !right;
        node = 2 * node + 1 + int'(right);
      end
    end
  end

endmodule
