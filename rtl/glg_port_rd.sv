module glg_port_rd
  import glg_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // accepted read address
    input logic ar_valid,
    output logic ar_ready,
    input logic [ID_W-1:0] ar_id,
    input logic [ADDR_W-1:0] ar_addr,
    input logic [AXI_LEN_W-1:0] ar_len,
    input logic [AXI_SIZE_W-1:0] ar_size,
    input logic [AXI_BURST_W-1:0] ar_burst,
    input logic [AXI_CACHE_W-1:0] ar_cache,
    input logic ar_epoch,

    // address decode
    output logic map_valid,
    output logic [ADDR_W-1:0] map_addr,
    output logic map_epoch,
    input map_t map_out,

    // sector request
    input  logic  accel,
    output logic  cand_valid,
    output sreq_t cand,
    input  logic  cand_take,

    // sector responses
    input logic  rsp_valid,
    input rrsp_t rsp,

    // read data channel
    output logic rvalid,
    input logic rready,
    output logic [ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [AXI_RESP_W-1:0] rresp,
    output logic rlast,
    output logic [RUSER_W-1:0] ruser,
    output logic [BEAT_BYTES_W-1:0] rbytes,

    // decode errors, held back while evt_block is high
    input logic evt_block,
    output logic evt_decerr,
    output logic [ADDR_W-1:0] evt_addr,

    // beats answered SLVERR by their sector response
    output logic [PORT_ERR_COUNT_W-1:0] evt_slverr,
    output logic [ADDR_W-1:0] evt_slverr_addr,

    // sectors done, with the frame parity of their burst
    output logic done_local,
    output logic done_local_parity,
    output logic done_rsp,
    output logic done_rsp_parity,
    output logic done_pair,
    output logic done_pair_parity,

    output logic idle
);

  localparam int BURSTS = OUTSTANDING;
  localparam int BURST_W = $clog2(BURSTS);
  localparam int unsigned MAPQ_DEPTH = 6;
  localparam int PAGE_LOG2 = 12;

  typedef struct packed {
    logic [BURST_W-1:0] burst;
    logic first;
    logic last;
    logic [BEAT_BYTES_W-1:0] bytes;
    logic alloc;
    logic epoch;
    logic [ADDR_W-1:0] addr;
  } beat_meta_t;

  typedef struct packed {
    beat_meta_t meta;
    map_t map;
  } mapped_t;

  typedef struct packed {
    logic [PAGE_LOG2-1:0] second;
    logic [ADDR_W-1:0] first;
  } slot_addr_t;

  // burst intake
  logic gen_load_ready;
  logic gen_valid;
  logic gen_take;
  logic [ADDR_W-1:0] gen_addr;
  logic gen_first;
  logic gen_last;
  logic [BEAT_BYTES_W-1:0] gen_bytes;
  logic order_alloc_ready;
  logic [BURST_W-1:0] order_alloc_idx;
  logic load_fire;
  logic [BURST_W-1:0] cur_burst;
  logic cur_alloc;
  logic cur_epoch;

  // decode pipe
  beat_meta_t gen_meta;
  mapped_t head;
  logic head_valid;
  logic mapq_drained;
  logic pop;
  logic local_fire;
  logic local_done;

  // compressed pairs
  mapped_t hold;
  mapped_t issue;
  logic hold_valid;
  logic head_comp;
  logic head_waits;
  logic partner;
  logic pair;
  logic issue_ready;
  logic issue_fire;
  logic rob_alloc;
  logic [1:0] unused_ar_cache;
  logic [PORT_W-1:0] unused_rsp_port;

  // slots and ordering
  logic rob_alloc_ready;
  logic [TAG_W-1:0] rob_slot;
  logic first_fill;
  logic [BURST_W-1:0] first_fill_burst;
  logic [BURSTS-1:0] first_ready;
  logic [BURSTS-1:0] may_start;
  logic [BURSTS-1:0][TAG_W-1:0] first_slot;
  logic sel_valid;
  logic sel_ready;
  logic [BURST_W-1:0] sel_idx;
  logic [ID_W-1:0] sel_id;
  logic order_idle;
  logic rob_idle;

  assign load_fire = ar_valid && gen_load_ready && order_alloc_ready;
  assign ar_ready = gen_load_ready && order_alloc_ready;
  assign unused_ar_cache = ar_cache[1:0];
  assign unused_rsp_port = rsp.port;

  glg_port_burst u_gen (
      .clk(clk),
      .rst_n(rst_n),
      .load(load_fire),
      .load_addr(ar_addr),
      .load_len(ar_len),
      .load_size(ar_size),
      .load_burst(ar_burst),
      .load_ready(gen_load_ready),
      .beat_valid(gen_valid),
      .beat_take(gen_take),
      .beat_addr(gen_addr),
      .beat_first(gen_first),
      .beat_last(gen_last),
      .beat_bytes(gen_bytes)
  );

  glg_port_order #(
      .N(BURSTS)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(load_fire),
      .alloc_id(ar_id),
      .alloc_ready(order_alloc_ready),
      .alloc_idx(order_alloc_idx),
      .done(first_ready & may_start),
      .sel_valid(sel_valid),
      .sel_ready(sel_ready),
      .sel_idx(sel_idx),
      .sel_id(sel_id),
      .idle(order_idle)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_burst <= '0;
      cur_alloc <= 1'b0;
      cur_epoch <= 1'b0;
    end else if (load_fire) begin
      cur_burst <= order_alloc_idx;
      cur_alloc <= |ar_cache[3:2];
      cur_epoch <= ar_epoch;
    end
  end

  // beats enter the decoder only with room reserved behind it
  assign map_valid = gen_take;
  assign map_addr  = gen_addr;
  assign map_epoch = cur_epoch;

  always_comb begin
    gen_meta.burst = cur_burst;
    gen_meta.first = gen_first;
    gen_meta.last  = gen_last;
    gen_meta.bytes = gen_bytes;
    gen_meta.alloc = cur_alloc;
    gen_meta.epoch = cur_epoch;
    gen_meta.addr  = gen_addr;
  end

  glg_port_mapq #(
      .META_W($bits(beat_meta_t)),
      .DEPTH (MAPQ_DEPTH)
  ) u_mapq (
      .clk(clk),
      .rst_n(rst_n),
      .gen_valid(gen_valid),
      .gen_meta(gen_meta),
      .gen_take(gen_take),
      .map_out(map_out),
      .head_valid(head_valid),
      .head_meta(head.meta),
      .head_map(head.map),
      .pop(pop),
      .drained(mapq_drained)
  );

  // A compressed beat that is not the last of its burst waits in the hold register for the
  // next beat's decode, which either completes its pair or lets it go alone. A compressed beat
  // behind a held beat that goes alone takes its place even when it is the last of its burst,
  // so that a burst boundary costs no cycle.
  assign head_comp = head_valid && head.map.comp && !head.map.decerr;
  assign head_waits = head_comp && !head.meta.last;
  assign partner = head_comp && head.map.part == hold.map.part && head.map.slice == hold.map.slice
      && head.map.dsec == hold.map.dsec && head.map.half != hold.map.half;
  assign pair = hold_valid && !hold.meta.last && partner;
  assign issue = hold_valid ? hold : head;
  assign issue_ready = hold_valid ? hold.meta.last || head_valid :
      head_valid && !head.map.decerr && !head_waits;

  // one slot per decode error, single beat or pair
  assign local_fire = head_valid && head.map.decerr && rob_alloc_ready;
  assign local_done = local_fire && !hold_valid && !evt_block;
  assign cand_valid = issue_ready && rob_alloc_ready;
  assign issue_fire = cand_valid && cand_take;
  assign rob_alloc = local_done || issue_fire;
  assign pop = local_done || (!hold_valid && (head_waits || issue_fire))
      || (issue_fire && hold_valid && (pair || head_comp));
  assign evt_decerr = local_done;
  assign evt_addr = head.meta.addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (!hold_valid) begin
      hold_valid <= head_waits;
    end else if (issue_fire) begin
      hold_valid <= !pair && head_comp;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_valid ? issue_fire && !pair && head_comp : head_waits) begin
      hold <= head;
    end
  end

  always_comb begin
    cand = '0;
    cand.internal = 1'b0;
    cand.port = PORT_W'(PORT);
    cand.tag = rob_slot;
    cand.kind = REQ_READ;
    cand.amo = AMO_NONE;
    cand.dram = issue.map.dram;
    cand.alloc = issue.meta.alloc;
    cand.accel = accel;
    cand.part = issue.map.part;
    cand.slice = issue.map.slice;
    cand.quad = issue.map.quad;
    cand.row = issue.map.row;
    cand.dsec = issue.map.dsec;
  end

  glg_port_rob #(
      .BURSTS(BURSTS)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(rob_alloc),
      .alloc_ready(rob_alloc_ready),
      .alloc_slot(rob_slot),
      .alloc_first(issue.meta.first),
      .alloc_last(pair ? head.meta.last : issue.meta.last),
      .alloc_pair(pair),
      .alloc_bytes(issue.meta.bytes),
      .alloc_second_bytes(head.meta.bytes),
      .alloc_burst(issue.meta.burst),
      .alloc_decerr(issue.map.decerr),
      .alloc_comp(issue.map.comp),
      .alloc_half(issue.map.half),
      .alloc_elem8(issue.map.elem8),
      .rsp_valid(rsp_valid),
      .rsp_tag(rsp.tag),
      .rsp_err(rsp.err),
      .rsp_poison(rsp.poison),
      .rsp_data(rsp.data),
      .first_fill(first_fill),
      .first_fill_burst(first_fill_burst),
      .may_start(may_start),
      .next_valid(sel_valid),
      .next_ready(sel_ready),
      .next_id(sel_id),
      .next_slot(first_slot[sel_idx]),
      .rvalid(rvalid),
      .rready(rready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .ruser(ruser),
      .rbytes(rbytes),
      .idle(rob_idle)
  );

  // first beat of each burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_ready <= '0;
    end else begin
      if (load_fire) begin
        first_ready[order_alloc_idx] <= 1'b0;
      end
      if (local_done && head.meta.first) begin
        first_ready[head.meta.burst] <= 1'b1;
      end
      if (first_fill) begin
        first_ready[first_fill_burst] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rob_alloc && issue.meta.first) begin
      first_slot[issue.meta.burst] <= rob_slot;
    end
  end

  // frame parity of every slot sent to a partition, and the beats it serves
  logic [OUTSTANDING-1:0] slot_parity;
  logic [OUTSTANDING-1:0] slot_pair;
  logic [OUTSTANDING-1:0] slot_comp;
  logic [OUTSTANDING-1:0] slot_half;

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      slot_parity[rob_slot] <= issue.meta.epoch;
      slot_pair[rob_slot]   <= pair;
      slot_comp[rob_slot]   <= issue.map.comp;
      slot_half[rob_slot]   <= issue.map.half;
    end
  end

  // beat addresses of every slot
  slot_addr_t slot_addr_in;
  slot_addr_t slot_addr_out;
  logic rsp_first_bad;
  logic rsp_second_bad;
  logic err_first;
  logic err_second;

  // The second beat of a pair keeps only its offset in the 4 KiB page, which no burst crosses.
  assign slot_addr_in.first  = issue.meta.addr;
  assign slot_addr_in.second = head.meta.addr[PAGE_LOG2-1:0];

  glg_sram_1r1w #(
      .DEPTH(OUTSTANDING),
      .WIDTH($bits(slot_addr_t))
  ) u_slot_addr (
      .clk(clk),
      .wr_en(issue_fire),
      .wr_addr(rob_slot),
      .wr_data(slot_addr_in),
      .rd_en(rsp_valid),
      .rd_addr(rsp.tag),
      .rd_data(slot_addr_out)
  );

  // beats of a response that the reorder buffer answers SLVERR
  assign rsp_first_bad = rsp.err ||
      (slot_comp[rsp.tag] ? rsp.poison[slot_half[rsp.tag]] : rsp.poison != '0);
  assign rsp_second_bad = slot_pair[rsp.tag] && (rsp.err || rsp.poison[!slot_half[rsp.tag]]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_first  <= 1'b0;
      err_second <= 1'b0;
    end else begin
      err_first  <= rsp_valid && rsp_first_bad;
      err_second <= rsp_valid && rsp_second_bad;
    end
  end

  assign evt_slverr = PORT_ERR_COUNT_W'(err_first) + PORT_ERR_COUNT_W'(err_second);
  assign evt_slverr_addr = err_first ? slot_addr_out.first :
      {slot_addr_out.first[ADDR_W-1:PAGE_LOG2], slot_addr_out.second};

  // a pair's response completes both of its beats
  assign done_local = local_done;
  assign done_local_parity = head.meta.epoch;
  assign done_rsp = rsp_valid;
  assign done_rsp_parity = slot_parity[rsp.tag];
  assign done_pair = rsp_valid && slot_pair[rsp.tag];
  assign done_pair_parity = slot_parity[rsp.tag];

  assign idle = !gen_valid && mapq_drained && !hold_valid && order_idle && rob_idle &&
      !err_first && !err_second;

endmodule
