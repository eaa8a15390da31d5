module glg_tag
  import glg_pkg::*;
  import glg_cache_pkg::*;
#(
    parameter int QUEUE_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    glg_sreq_if.dst lane,

    // lookup stage, held while advance is low
    output logic look_valid,
    output logic look_ready,
    output sreq_t look_req,
    output logic [LINE_W-1:0] look_line,
    output logic [SEC_W-1:0] look_sector,
    output logic look_hit,
    output logic [WAY_W-1:0] look_way,
    output set_t look_set,
    input logic advance,

    // tag write from the lookup stage
    input logic update,
    input set_t update_set,

    // sector state of a retiring miss, written between lookups
    input logic retire_valid,
    input logic [SET_W-1:0] retire_set,
    input logic [WAY_W-1:0] retire_way,
    input logic [LINE_SECTORS-1:0] retire_sv,
    input logic [LINE_SECTORS-1:0] retire_sd,
    output logic retire_ready,
    output logic retire_done,

    output logic init_done
);

  localparam int INIT_W = SET_W + 1;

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

  assign init_done = init_count == INIT_W'(SETS);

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

  // a retiring miss takes the read port for one cycle and the write port in the next,
  // and the lookup waits for both
  logic retire_steal;
  logic retire_write;
  logic [SET_W-1:0] held_set;
  logic [WAY_W-1:0] held_way;
  logic [LINE_SECTORS-1:0] held_sv;
  logic [LINE_SECTORS-1:0] held_sd;
  set_t retire_word;

  assign retire_ready = init_done && !retire_write;
  assign retire_steal = retire_valid && retire_ready;
  assign look_ready   = !retire_steal && !retire_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_write <= 1'b0;
    end else begin
      retire_write <= retire_steal;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_steal) begin
      held_set <= retire_set;
      held_way <= retire_way;
      held_sv  <= retire_sv;
      held_sd  <= retire_sd;
    end
  end

  assign retire_done = retire_write;

  // lookup register; the tag set is read again every cycle it is held
  logic load;
  logic [SET_W-1:0] read_set;
  set_t ram_set;
  logic ram_wr_en;
  logic [SET_W-1:0] ram_wr_addr;
  set_t ram_wr_data;
  logic last_wr;
  set_t last_wr_data;

  assign load = (!look_valid || advance) && !queue_empty && !retire_steal;
  assign queue_pop = load;

  always_comb begin
    if (retire_steal) begin
      read_set = retire_set;
    end else if (load) begin
      read_set = queue_head.dsec[SEC_W+:SET_W];
    end else begin
      read_set = look_line[SET_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid <= 1'b0;
    end else if (load) begin
      look_valid <= 1'b1;
    end else if (advance) begin
      look_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      look_req <= queue_head;
    end
  end

  assign look_line = look_req.dsec[DSEC_W-1:SEC_W];
  assign look_sector = look_req.dsec[SEC_W-1:0];

  // the set word read last cycle, with a write of that cycle to the same set bypassed
  assign look_set = last_wr ? last_wr_data : ram_set;

  always_comb begin
    retire_word = look_set;
    retire_word.way[held_way].sv = look_set.way[held_way].sv | held_sv;
    retire_word.way[held_way].sd = look_set.way[held_way].sd | held_sd;
  end

  always_comb begin
    ram_wr_en   = 1'b1;
    ram_wr_addr = init_count[SET_W-1:0];
    ram_wr_data = init_word;
    if (init_done) begin
      ram_wr_en   = update || retire_write;
      ram_wr_addr = retire_write ? held_set : look_line[SET_W-1:0];
      ram_wr_data = retire_write ? retire_word : update_set;
    end
  end

  glg_sram_1r1w #(
      .DEPTH(SETS),
      .WIDTH($bits(set_t))
  ) u_tags (
      .clk(clk),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en(1'b1),
      .rd_addr(read_set),
      .rd_data(ram_set)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_wr <= 1'b0;
    end else begin
      last_wr <= ram_wr_en && ram_wr_addr == read_set;
    end
  end

  always_ff @(posedge clk) begin
    last_wr_data <= ram_wr_data;
  end

  // hit compare
  always_comb begin
    look_hit = 1'b0;
    look_way = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (look_set.way[w].valid && look_set.way[w].tag == look_line[LINE_W-1:SET_W]) begin
        look_hit = 1'b1;
        look_way = look_way | WAY_W'(w);
      end
    end
  end

endmodule
