module glg_tag_repl
  import glg_pkg::*;
  import glg_cache_pkg::*;
#(
    localparam int LEVELS = WAY_W
) (
    input repl_t state,
    input logic accel,
    input logic [WAYS-1:0] candidates,
    output logic [WAYS-1:0] victim,
    input logic touch,
    input logic [WAYS-1:0] touch_way,
    output repl_t next_state
);

  // node of the tree on the path to a leaf at a level, heap order from the root
  function automatic int path_node(int leaf, int level);
    int node;
    node = 0;
    for (int l = 0; l < level; l++) begin
      node = 2 * node + 1 + ((leaf >> (LEVELS - 1 - l)) & 1);
    end
    return node;
  endfunction

  function automatic logic path_right(int leaf, int level);
    return 1'((leaf >> (LEVELS - 1 - level)) & 1);
  endfunction

  // rank order of every pair, shared by the pick and the update
  logic [WAYS-1:0][WAYS-1:0] older;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      for (int v = 0; v < WAYS; v++) begin
        older[w][v] = state.rank[w] > state.rank[v];
      end
    end
  end

  // lru victim: the candidate older than every other candidate
  logic [WAYS-1:0] lru_victim;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      lru_victim[w] = candidates[w];
      for (int v = 0; v < WAYS; v++) begin
        if (v != w && candidates[v] && !older[w][v]) begin
          lru_victim[w] = 1'b0;
        end
      end
    end
  end

  // plru victim: a leaf is taken when every node on its path points to it,
  // and a subtree without candidates is never entered
  logic [2*WAYS-2:0] has_cand;
  logic [  WAYS-2:0] go_right;
  logic [  WAYS-1:0] plru_victim;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      has_cand[WAYS-1+w] = candidates[w];
    end
    for (int n = WAYS - 2; n >= 0; n--) begin
      has_cand[n] = has_cand[2*n+1] || has_cand[2*n+2];
    end
    for (int n = 0; n < WAYS - 1; n++) begin
      if (!has_cand[2*n+1]) begin
        go_right[n] = 1'b1;
      end else if (!has_cand[2*n+2]) begin
        go_right[n] = 1'b0;
      end else begin
        go_right[n] = state.plru[n];
      end
    end
    for (int w = 0; w < WAYS; w++) begin
      plru_victim[w] = candidates[w];
      for (int level = 0; level < LEVELS; level++) begin
        if (go_right[path_node(w, level)] != path_right(w, level)) begin
          plru_victim[w] = 1'b0;
        end
      end
    end
  end

  assign victim = accel ? plru_victim : lru_victim;

  // cpu touches age every way younger than the touched one, accelerator touches flip the tree
  logic [WAYS-1:0] younger;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      younger[w] = 1'b0;
      for (int v = 0; v < WAYS; v++) begin
        if (touch_way[v] && older[v][w]) begin
          younger[w] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    next_state = state;
    if (touch && !accel) begin
      for (int w = 0; w < WAYS; w++) begin
        if (touch_way[w]) begin
          next_state.rank[w] = '0;
        end else if (younger[w]) begin
          next_state.rank[w] = state.rank[w] + 1'b1;
        end
      end
    end
    if (touch && accel) begin
      for (int w = 0; w < WAYS; w++) begin
        for (int level = 0; level < LEVELS; level++) begin
          if (touch_way[w]) begin
            next_state.plru[path_node(w, level)] = !path_right(w, level);
          end
        end
      end
    end
  end

endmodule
