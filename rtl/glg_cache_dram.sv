module glg_cache_dram
  import glg_pkg::*;
  import glg_cache_pkg::*;
#(
    parameter int CHAN = 0,
    parameter int DEPTH = 4,
    localparam int CHAN_W = CHAN_IDX_W,
    localparam int CHUNK_W = DSEC_W - DRAM_COL_W + CHAN_W
) (
    input logic clk,
    input logic rst_n,

    // in-order requests from the write stage, whose space and slots the compare stage
    // checks a cycle earlier, so this cycle's push is counted as taken
    input logic push,
    input logic push_direct_read,
    input cache_dreq_t push_req,
    output logic space,
    output logic slot_avail,

    // write-back of non-allocating entries, ahead of the queue
    input  logic  drain_valid,
    input  dreq_t drain_req,
    output logic  drain_ready,
    input  logic  wr_hold,

    // write-back buffer, next in line
    input  logic  wb_valid,
    input  dreq_t wb_req,
    output logic  wb_ready,

    glg_dreq_if.client dram,

    // responses toward the ports
    output logic  rd_push,
    output rrsp_t rd_rsp,
    output logic  wr_push,
    output wrsp_t wr_rsp,

    // fetched sectors toward the mshr file
    output logic fill_valid,
    output logic [MSHR_W-1:0] fill_entry,
    output logic [SEC_W-1:0] fill_sector,
    output fill_sector_t fill_data,
    input logic [LINE_W-1:0] fill_line,

    output logic err_valid,
    output logic [ADDR_W-1:0] err_addr
);

  // dram linear address of a channel sector, inverting the channel fold
  function automatic logic [ADDR_W-1:0] linear_addr(logic [DSEC_W-1:0] sector);
    logic [CHUNK_W-1:0] chunk;
    logic [ CHAN_W-1:0] fold;
    chunk = {sector[DSEC_W-1:DRAM_COL_W], CHAN_W'(0)};
    fold  = CHAN_W'(CHAN);
    for (int b = CHAN_W; b < CHUNK_W; b++) begin
      fold[b%CHAN_W] ^= chunk[b];
    end
    chunk[CHAN_W-1:0] = fold;
    return ADDR_W'({chunk, sector[DRAM_COL_W-1:0], SECTOR_LOG2'(0)});
  endfunction

  // direct read slots
  logic [DIRECT_SLOTS-1:0] slot_busy;
  logic [SLOT_W-1:0] slot_pick;

  always_comb begin
    slot_pick = '0;
    for (int s = DIRECT_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        slot_pick = SLOT_W'(s);
      end
    end
  end

  // busy slot count for the compare stage
  logic [SLOT_W:0] slots_used;

  assign slot_avail = slots_used + (SLOT_W + 1)'(push && push_direct_read)
      < (SLOT_W + 1)'(DIRECT_SLOTS);

  // request queue
  cache_dreq_t queue_in;
  cache_dreq_t head;
  /* verilator lint_off UNUSEDSIGNAL */
  // the compare stage counts entries, and the checker watches full
  logic queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_empty;
  logic queue_pop;
  logic [$clog2(DEPTH+1)-1:0] queue_count;

  always_comb begin
    queue_in = push_req;
    if (push_direct_read) begin
      queue_in.dreq.tag = DRAM_TAG_W'(slot_pick);
    end
  end

  glg_fifo #(
      .WIDTH($bits(cache_dreq_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(queue_in),
      .full(queue_full),
      .pop(queue_pop),
      .pop_data(head),
      .empty(queue_empty),
      .count(queue_count)
  );

  assign space = queue_count + $clog2(DEPTH + 1)'(push) < $clog2(DEPTH + 1)'(DEPTH);

  // channel port in the order drain writes, write-backs, queue, where a queued write also
  // waits while the engine acknowledges
  logic head_ok;

  assign head_ok = !queue_empty && !(head.dreq.write && wr_hold);
  assign dram.req_valid = drain_valid || wb_valid || head_ok;
  assign dram.req = drain_valid ? drain_req : wb_valid ? wb_req : head.dreq;
  // every read comes from the queue, with the port whose request needed it
  assign dram.req_port = head.port;
  assign drain_ready = dram.req_ready;
  assign wb_ready = dram.req_ready && !drain_valid;
  assign queue_pop = !drain_valid && !wb_valid && head_ok && dram.req_ready;

  assign wr_push = queue_pop && head.dreq.write;
  assign wr_rsp.port = head.port;
  assign wr_rsp.tag = head.port_tag;
  assign wr_rsp.err = 1'b0;
  assign wr_rsp.old = '0;

  // responses, registered once
  logic rsp_valid;
  drsp_t rsp;
  logic rsp_fill;
  logic [SLOT_W-1:0] rsp_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= dram.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dram.rsp_valid) begin
      rsp <= dram.rsp;
    end
  end

  assign rsp_fill = rsp.tag[FILL_TAG_BIT];
  assign rsp_slot = rsp.tag[SLOT_W-1:0];

  // Response address of each direct read, read from RAM as its data arrives. A slot is
  // taken again only after its response, so the read never meets the write of its slot.
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0]  tag;
    logic [DSEC_W-1:0] dsec;
  } slot_t;

  slot_t slot_in;
  slot_t slot_out;

  assign slot_in.port = push_req.port;
  assign slot_in.tag  = push_req.port_tag;
  assign slot_in.dsec = push_req.dreq.dsec;

  glg_sram_1r1w #(
      .DEPTH(DIRECT_SLOTS),
      .WIDTH($bits(slot_t))
  ) u_slots (
      .clk(clk),
      .wr_en(push && push_direct_read),
      .wr_addr(slot_pick),
      .wr_data(slot_in),
      .rd_en(dram.rsp_valid && !dram.rsp.tag[FILL_TAG_BIT]),
      .rd_addr(dram.rsp.tag[SLOT_W-1:0]),
      .rd_data(slot_out)
  );

  // a half with a read error returns zero data, and fills its granules with poison
  logic [DATA_W-1:0] rsp_clean;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    assign rsp_clean[h*HALF_W+:HALF_W] = rsp.err[h] ? '0 : rsp.data[h*HALF_W+:HALF_W];
    assign fill_data.poison[h*HALF_GRANULES+:HALF_GRANULES] = {HALF_GRANULES{rsp.err[h]}};
  end

  assign rd_push = rsp_valid && !rsp_fill;
  assign rd_rsp.port = slot_out.port;
  assign rd_rsp.tag = slot_out.tag;
  assign rd_rsp.err = 1'b0;
  assign rd_rsp.poison = rsp.err;
  assign rd_rsp.data = rsp_clean;

  assign fill_valid = rsp_valid && rsp_fill;
  assign fill_entry = rsp.tag[SEC_W+:MSHR_W];
  assign fill_sector = rsp.tag[SEC_W-1:0];
  assign fill_data.data = rsp_clean;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy  <= '0;
      slots_used <= '0;
    end else begin
      slots_used <= slots_used + (SLOT_W + 1)'(push && push_direct_read) - (SLOT_W + 1)'(rd_push);
      for (int s = 0; s < DIRECT_SLOTS; s++) begin
        if (push && push_direct_read && slot_pick == SLOT_W'(s)) begin
          slot_busy[s] <= 1'b1;
        end else if (rd_push && rsp_slot == SLOT_W'(s)) begin
          slot_busy[s] <= 1'b0;
        end
      end
    end
  end

  // read error event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_addr  <= '0;
    end else begin
      err_valid <= rsp_valid && rsp.err != '0;
      if (rsp_valid && rsp.err != '0) begin
        err_addr <= linear_addr(rsp_fill ? {fill_line, fill_sector} : slot_out.dsec);
      end
    end
  end

endmodule
