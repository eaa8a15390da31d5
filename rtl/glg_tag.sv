module glg_tag
  import glg_pkg::*;
  import glg_cache_pkg::*;
#(
    parameter int QUEUE_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    glg_sreq_if.dst lane,

    // clean-and-invalidate steps, one line each
    input logic walk_valid,
    input logic [SLICE_SET_W-1:0] walk_set,
    input logic [WAY_W-1:0] walk_way,
    output logic walk_ready,
    output logic walk_busy,

    // read stage
    output logic [LINE_W-1:0] r_line,
    output logic move,

    // compare stage, held while advance is low
    output logic c_valid,
    output logic c_walk,
    output logic [WAY_W-1:0] c_walk_way,
    output sreq_t c_req,
    output logic [LINE_W-1:0] c_line,
    output logic [SEC_W-1:0] c_sector,
    output set_t c_set,
    output logic c_hit,
    output logic [WAYS-1:0] c_hit_way,
    output logic [WAY_W-1:0] c_way,
    input logic c_advance,

    // row written by the lookup leaving the compare stage, one cycle later
    input logic c_write,
    input set_t c_new_set,

    output logic init_done
);

  localparam int INIT_W = SLICE_SET_W + 1;

  // tag invalidation after reset, one set per cycle
  logic [INIT_W-1:0] init_count;
  set_t init_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_count <= '0;
    end else if (!init_done) begin
      init_count <= init_count + 1'b1;
    end
  end

  assign init_done = init_count == INIT_W'(SLICE_SETS);

  always_comb begin
    init_word = '0;
    for (int w = 0; w < WAYS; w++) begin
      init_word.repl.rank[w] = WAY_W'(w);
    end
  end

  // input queue, closed until the tags are clear
  logic queue_full;
  logic queue_empty;
  logic queue_pop;
  sreq_t queue_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // only emptiness and fullness matter
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lane.ready = init_done && !queue_full;

  glg_fifo #(
      .WIDTH($bits(sreq_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(lane.valid && lane.ready),
      .push_data(lane.req),
      .full(queue_full),
      .pop(queue_pop),
      .pop_data(queue_head),
      .empty(queue_empty),
      .count(queue_count)
  );

  // read stage: lookups and walk steps take turns
  logic r_valid;
  logic hold;
  logic r_load;
  logic pick_walk;
  logic pick_lane;
  logic walk_turn;
  logic r_walk;
  logic [WAY_W-1:0] r_walk_way;
  sreq_t r_req;
  logic [SLICE_SET_W-1:0] r_set_idx;

  assign hold = c_valid && !c_advance;
  assign move = !hold;
  assign r_load = move || !r_valid;
  assign pick_walk = r_load && init_done && walk_valid && (walk_turn || queue_empty);
  assign pick_lane = r_load && !queue_empty && !pick_walk;
  assign walk_ready = pick_walk;
  assign queue_pop = pick_lane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid   <= 1'b0;
      walk_turn <= 1'b0;
    end else begin
      if (r_load) begin
        r_valid <= pick_walk || pick_lane;
      end
      if (pick_walk) begin
        walk_turn <= 1'b0;
      end else if (pick_lane) begin
        walk_turn <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_walk) begin
      r_walk <= 1'b1;
      r_walk_way <= walk_way;
      r_req <= '0;
      r_req.dsec <= DSEC_W'({walk_set, SEC_W'(0)});
    end else if (pick_lane) begin
      r_walk <= 1'b0;
      r_walk_way <= '0;
      r_req <= queue_head;
    end
  end

  assign r_line = r_req.dsec[DSEC_W-1:SEC_W];
  assign r_set_idx = r_line[SLICE_SET_W-1:0];

  // tag memory: the read stage addresses it, the write stage writes it
  logic w_write;
  logic [SLICE_SET_W-1:0] w_set_idx;
  set_t w_row;
  logic ram_wr_en;
  logic [SLICE_SET_W-1:0] ram_wr_addr;
  set_t ram_wr_data;
  set_t ram_q;

  always_comb begin
    ram_wr_en   = 1'b1;
    ram_wr_addr = init_count[SLICE_SET_W-1:0];
    ram_wr_data = init_word;
    if (init_done) begin
      ram_wr_en   = w_write;
      ram_wr_addr = w_set_idx;
      ram_wr_data = w_row;
    end
  end

  glg_sram_1r1w #(
      .DEPTH(SLICE_SETS),
      .WIDTH($bits(set_t))
  ) u_tags (
      .clk(clk),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en(move),
      .rd_addr(r_set_idx),
      .rd_data(ram_q)
  );

  // Compare stage row: the read data, replaced by the last write and then by the write
  // stage when they hit the same set. The selects are decided a cycle early. A held
  // compare stage keeps its selects, and the read port and both bypass rows stand still.
  logic sel_last;
  logic sel_write;
  set_t last_row;
  logic [SLICE_SET_W-1:0] c_set_idx;

  assign c_set_idx = c_line[SLICE_SET_W-1:0];

  always_comb begin
    if (sel_write) begin
      c_set = w_row;
    end else if (sel_last) begin
      c_set = last_row;
    end else begin
      c_set = ram_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid   <= 1'b0;
      sel_last  <= 1'b0;
      sel_write <= 1'b0;
      w_write   <= 1'b0;
    end else begin
      if (move) begin
        c_valid   <= r_valid;
        sel_write <= c_write && c_set_idx == r_set_idx;
        sel_last  <= w_write && w_set_idx == r_set_idx;
      end
      w_write <= c_write;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      c_walk <= r_walk;
      c_walk_way <= r_walk_way;
      c_req <= r_req;
    end
    if (c_write) begin
      w_set_idx <= c_set_idx;
      w_row <= c_new_set;
    end
    if (w_write && move) begin
      last_row <= w_row;
    end
  end

  assign c_line = c_req.dsec[DSEC_W-1:SEC_W];
  assign c_sector = c_req.dsec[SEC_W-1:0];
  assign walk_busy = (r_valid && r_walk) || (c_valid && c_walk);

  // hit compare
  always_comb begin
    c_way = '0;
    for (int w = 0; w < WAYS; w++) begin
      c_hit_way[w] = !c_walk && c_set.way[w].valid && c_set.way[w].tag == c_line[LINE_W-1:SLICE_SET_W];
      if (c_hit_way[w]) begin
        c_way = c_way | WAY_W'(w);
      end
    end
  end

  assign c_hit = c_hit_way != '0;

endmodule
