module glg_port_wr
  import glg_pkg::*;
#(
    parameter int PORT = 0,
    parameter int PACK_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // accepted write address
    input logic aw_valid,
    output logic aw_ready,
    input logic [ID_W-1:0] aw_id,
    input logic [ADDR_W-1:0] aw_addr,
    input logic [AXI_LEN_W-1:0] aw_len,
    input logic [AXI_SIZE_W-1:0] aw_size,
    input logic [AXI_BURST_W-1:0] aw_burst,
    input logic [AXI_CACHE_W-1:0] aw_cache,
    input logic [AWUSER_W-1:0] aw_user,
    input logic aw_epoch,

    // accepted write data, whose payload joins the sector after it is issued, and a beat
    // answered locally or encoded waits for every issued beat to leave
    input logic w_valid,
    output logic w_ready,
    input logic [STRB_W-1:0] w_strb,
    input logic w_full_sector,
    input logic w_local_ok,
    output logic w_hold,

    // compressed beats into the encoder, whose halves wait in the port until their sector
    // leaves
    output logic pack_push,
    output logic pack_elem8,
    input  logic pack_room,

    // address decode
    output logic map_valid,
    output logic [ADDR_W-1:0] map_addr,
    output logic map_epoch,
    input map_t map_out,

    // sector request
    input  logic  accel,
    output logic  cand_valid,
    output sreq_t cand,
    output logic  cand_comp,
    output logic  cand_pair,
    output logic  cand_half,
    input  logic  cand_take,

    // write acknowledgements
    input logic  rsp_valid,
    input wrsp_t rsp,

    // write response channel
    output logic bvalid,
    input logic bready,
    output logic [ID_W-1:0] bid,
    output logic [AXI_RESP_W-1:0] bresp,
    output logic [BUSER_W-1:0] buser,

    // beat errors, held back while evt_block is high, and acknowledgement errors, which
    // hold back every other event of the port
    input logic evt_block,
    output logic evt_ack,
    output logic evt_decerr,
    output logic evt_slverr,
    output logic [ADDR_W-1:0] evt_addr,

    // sectors done, with the frame parity of their burst
    output logic done_local,
    output logic done_local_parity,
    output logic done_rsp,
    output logic done_rsp_parity,
    output logic done_pair,
    output logic done_pair_parity,

    output logic idle
);

  localparam int unsigned BURSTS = OUTSTANDING;
  localparam int BURST_W = $clog2(BURSTS);
  localparam int SLOTS = OUTSTANDING;
  localparam int PENDING_W = $clog2(SLOTS + 1);
  localparam int unsigned MAPQ_DEPTH = 6;
  localparam logic [AXI_SIZE_W-1:0] SIZE_WORD = 3'd2;
  localparam logic [AXI_SIZE_W-1:0] SIZE_DWORD = 3'd3;
  localparam logic [AXI_SIZE_W-1:0] SIZE_SECTOR = AXI_SIZE_W'(SECTOR_LOG2);
  localparam logic [STRB_W-1:0] HALF_LOW = STRB_W'({HALF_BYTES{1'b1}});
  localparam logic [STRB_W-1:0] HALF_HIGH = ~HALF_LOW;
  localparam int PACK_COUNT_W = $clog2(PACK_DEPTH + 1);
  localparam int unsigned PACK_QUEUE_DEPTH = BFP_ENC_LAT + 2;
  localparam int PACK_QUEUE_COUNT_W = $clog2(PACK_QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [BURST_W-1:0] burst;
    logic last;
    logic alloc;
    logic atomic;
    logic bad;
    amo_op_e amo;
    logic dword;
    logic full_size;
    logic epoch;
    logic [ADDR_W-1:0] addr;
  } beat_meta_t;

  typedef struct packed {
    beat_meta_t meta;
    map_t map;
  } mapped_t;

  // a compressed sector write, named by its first beat
  typedef struct packed {
    logic pair;
    logic half;
    logic [BURST_W-1:0] burst;
    logic alloc;
    logic epoch;
    logic [ADDR_W-1:0] addr;
    logic [PART_W-1:0] part;
    logic [SLICE_W-1:0] slice;
    logic [DSEC_W-1:0] dsec;
  } pack_req_t;

  // burst intake
  logic gen_load_ready;
  logic gen_valid;
  logic gen_take;
  logic [ADDR_W-1:0] gen_addr;
  logic gen_last;
  logic order_alloc_ready;
  logic [BURST_W-1:0] order_alloc_idx;
  logic load_fire;
  logic load_atomic;
  logic load_aligned;
  logic load_bad;
  logic [BURST_W-1:0] cur_burst;
  logic cur_alloc;
  logic cur_epoch;
  logic cur_atomic;
  logic cur_bad;
  amo_op_e cur_amo;
  logic cur_dword;
  logic cur_full_size;

  // decode pipe
  beat_meta_t gen_meta;
  mapped_t head;
  logic head_valid;
  logic mapq_drained;
  logic head_local;
  logic head_present;
  logic local_fire;
  logic issue;
  logic pop;
  logic [STRB_W-1:0] amo_lanes;
  logic unused_first;
  logic [BEAT_BYTES_W-1:0] unused_bytes;
  logic [1:0] unused_aw_cache;
  logic [PORT_W-1:0] unused_rsp_port;

  // compressed beats: the first of a possible pair waits as the open beat for the next one
  logic head_comp;
  logic head_full;
  logic head_refused;
  logic head_pack;
  logic open_valid;
  mapped_t open;
  logic open_room;
  logic partner;
  logic pack_fire;
  logic pair_fire;
  logic single_fire;
  logic pack_idle;
  logic plain_valid;
  logic pack_valid;
  logic plain_issue;
  logic pack_issue;
  pack_req_t queue_in;
  pack_req_t queue_head;
  logic queue_full;
  logic queue_empty;
  logic [PACK_QUEUE_COUNT_W-1:0] unused_queue_count;
  logic [BFP_ENC_LAT-1:0] enc_pipe;
  logic [PACK_COUNT_W-1:0] encoded;
  logic [PACK_COUNT_W-1:0] encoded_now;
  logic [PACK_COUNT_W-1:0] halves_needed;
  logic add_valid;
  logic [BURST_W-1:0] issue_burst;
  logic issue_epoch;
  logic issue_pair;
  logic [ADDR_W-1:0] issue_addr;

  // write slots and bursts
  logic slot_avail;
  logic [TAG_W-1:0] slot;
  logic slots_all_free;
  logic [SLOTS-1:0][BURST_W-1:0] slot_burst;
  logic [BURST_W-1:0] rsp_burst;
  logic [ADDR_W-1:0] ack_addr;
  logic [BURSTS-1:0][PENDING_W-1:0] pending;
  logic [BURSTS-1:0] issued_all;
  logic [BURSTS-1:0] any_decerr;
  logic [BURSTS-1:0] any_slverr;
  logic [BURSTS-1:0] is_atomic;
  logic [BURSTS-1:0] done;

  // response order
  logic sel_valid;
  logic sel_ready;
  logic sel_fire;
  logic [BURST_W-1:0] sel_idx;
  logic [ID_W-1:0] sel_id;
  logic order_idle;
  logic s1_valid;
  logic s1_move;
  logic [ID_W-1:0] s1_id;
  logic [AXI_RESP_W-1:0] s1_resp;
  logic s1_atomic;
  logic [BUSER_W-1:0] old_data;

  // atomic checks
  assign load_atomic = aw_user != AMO_NONE;
  assign load_aligned = (aw_size == SIZE_WORD) ? aw_addr[1:0] == '0 : aw_addr[2:0] == '0;
  assign load_bad = load_atomic &&
      !(aw_user <= AMO_CAS && aw_len == '0 &&
        (aw_size == SIZE_WORD || aw_size == SIZE_DWORD) && load_aligned);

  assign load_fire = aw_valid && gen_load_ready && order_alloc_ready;
  assign aw_ready = gen_load_ready && order_alloc_ready;
  assign unused_aw_cache = aw_cache[1:0];
  assign unused_rsp_port = rsp.port;

  glg_port_burst u_gen (
      .clk(clk),
      .rst_n(rst_n),
      .load(load_fire),
      .load_addr(aw_addr),
      .load_len(aw_len),
      .load_size(aw_size),
      .load_burst(aw_burst),
      .load_ready(gen_load_ready),
      .beat_valid(gen_valid),
      .beat_take(gen_take),
      .beat_addr(gen_addr),
      .beat_first(unused_first),
      .beat_last(gen_last),
      .beat_bytes(unused_bytes)
  );

  glg_port_order #(
      .N(BURSTS)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(load_fire),
      .alloc_id(aw_id),
      .alloc_ready(order_alloc_ready),
      .alloc_idx(order_alloc_idx),
      .done(done),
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
      cur_atomic <= 1'b0;
      cur_bad <= 1'b0;
      cur_amo <= AMO_NONE;
      cur_dword <= 1'b0;
      cur_full_size <= 1'b0;
    end else if (load_fire) begin
      cur_burst <= order_alloc_idx;
      cur_alloc <= |aw_cache[3:2];
      cur_epoch <= aw_epoch;
      cur_atomic <= load_atomic && !load_bad;
      cur_bad <= load_bad;
      cur_amo <= amo_op_e'(aw_user);
      cur_dword <= aw_size == SIZE_DWORD;
      cur_full_size <= aw_size >= SIZE_SECTOR;
    end
  end

  // beats enter the decoder only with room reserved behind it
  assign map_valid = gen_take;
  assign map_addr  = gen_addr;
  assign map_epoch = cur_epoch;

  always_comb begin
    gen_meta.burst = cur_burst;
    gen_meta.last = gen_last;
    gen_meta.alloc = cur_alloc;
    gen_meta.atomic = cur_atomic;
    gen_meta.bad = cur_bad;
    gen_meta.amo = cur_amo;
    gen_meta.dword = cur_dword;
    gen_meta.full_size = cur_full_size;
    gen_meta.epoch = cur_epoch;
    gen_meta.addr = gen_addr;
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

  // A compressed beat must be a full sector and never an atomic, or the port answers it.
  // Compressed beats and local answers free their buffer entry when taken, so both wait
  // until no uncompressed beat is left in the sector skid.
  assign head_present = head_valid && w_valid;
  assign head_comp = head.map.comp && !head.map.decerr;
  assign head_full = head.meta.full_size && w_full_sector;
  assign head_refused = head_comp && (head.meta.atomic || !head_full);
  assign head_local = head.map.decerr || head.meta.bad || head_refused;
  assign head_pack = head_comp && !head_local;

  // The open beat pairs with the next beat of its burst or goes alone, and either way it
  // needs a queue entry before the head can move.
  assign partner = open_valid && !open.meta.last && head_pack &&
      head.map.part == open.map.part && head.map.slice == open.map.slice &&
      head.map.dsec == open.map.dsec &&
      head.map.half != open.map.half;
  assign open_room = !open_valid || !queue_full;
  assign single_fire = open_valid && !queue_full && (open.meta.last || (head_present && !partner));
  assign pack_fire = head_present && head_pack && w_local_ok && pack_room && open_room;
  assign pair_fire = pack_fire && partner;
  assign local_fire = head_present && head_local && w_local_ok && open_room && !evt_block &&
      !evt_ack;

  // sectors leave in beat order, so an uncompressed beat waits for the compressed ones
  assign pack_idle = !open_valid && queue_empty;
  assign plain_valid = head_present && !head_local && !head_comp && slot_avail && pack_idle;
  assign pack_valid = !queue_empty && encoded_now >= halves_needed && slot_avail;
  assign cand_valid = plain_valid || pack_valid;
  assign issue = cand_valid && cand_take;
  assign plain_issue = issue && queue_empty;
  assign pack_issue = issue && !queue_empty;
  assign pop = local_fire || plain_issue || pack_fire;
  assign w_ready = pop;
  assign w_hold = plain_issue;
  assign pack_push = pack_fire;
  assign pack_elem8 = head.map.elem8;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
    end else if (pack_fire && !partner) begin
      open_valid <= 1'b1;
    end else if (pair_fire || single_fire) begin
      open_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pack_fire && !partner) begin
      open <= head;
    end
  end

  always_comb begin
    queue_in.pair  = pair_fire;
    queue_in.half  = open.map.half;
    queue_in.burst = open.meta.burst;
    queue_in.alloc = open.meta.alloc;
    queue_in.epoch = open.meta.epoch;
    queue_in.addr  = open.meta.addr;
    queue_in.part  = open.map.part;
    queue_in.slice = open.map.slice;
    queue_in.dsec  = open.map.dsec;
  end

  glg_fifo #(
      .WIDTH($bits(pack_req_t)),
      .DEPTH(PACK_QUEUE_DEPTH)
  ) u_pack_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(pair_fire || single_fire),
      .push_data(queue_in),
      .full(queue_full),
      .pop(pack_issue),
      .pop_data(queue_head),
      .empty(queue_empty),
      .count(unused_queue_count)
  );

  // Halves leave the encoder in beat order a fixed time after their beat, so a count of
  // those not yet sent tells whether the head sector is complete, counting the half that
  // arrives in this cycle.
  assign halves_needed = queue_head.pair ? PACK_COUNT_W'(2) : PACK_COUNT_W'(1);
  assign encoded_now   = encoded + PACK_COUNT_W'(enc_pipe[BFP_ENC_LAT-1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc_pipe <= '0;
      encoded  <= '0;
    end else begin
      enc_pipe <= {enc_pipe[BFP_ENC_LAT-2:0], pack_fire};
      encoded  <= encoded_now - (pack_issue ? halves_needed : '0);
    end
  end

  assign evt_decerr = local_fire && head.map.decerr;
  assign evt_slverr = evt_ack || (local_fire && !head.map.decerr);
  assign evt_addr = evt_ack ? ack_addr : head.meta.addr;

  // an atomic names its operand by the strobes of its addressed lanes
  assign amo_lanes = head.meta.dword ?
      STRB_W'(8'hff) << {head.meta.addr[SECTOR_LOG2-1:3], 3'b000} :
      STRB_W'(4'hf) << {head.meta.addr[SECTOR_LOG2-1:2], 2'b00};

  always_comb begin
    cand = '0;
    cand.internal = 1'b0;
    cand.port = PORT_W'(PORT);
    cand.tag = slot;
    cand.accel = accel;
    if (!queue_empty) begin
      cand.kind  = REQ_WRITE;
      cand.amo   = AMO_NONE;
      cand.dram  = 1'b1;
      cand.alloc = queue_head.alloc;
      cand.part  = queue_head.part;
      cand.slice = queue_head.slice;
      cand.dsec  = queue_head.dsec;
      cand.strb  = queue_head.pair ? '1 : queue_head.half ? HALF_HIGH : HALF_LOW;
    end else begin
      cand.kind = head.meta.atomic ? REQ_ATOMIC : REQ_WRITE;
      cand.amo = head.meta.atomic ? head.meta.amo : AMO_NONE;
      cand.amo_dword = head.meta.atomic && head.meta.dword;
      cand.dram = head.map.dram;
      cand.alloc = head.meta.alloc;
      cand.part = head.map.part;
      cand.slice = head.map.slice;
      cand.quad = head.map.quad;
      cand.row = head.map.row;
      cand.dsec = head.map.dsec;
      cand.strb = head.meta.atomic ? amo_lanes : w_strb;
    end
  end

  assign cand_comp   = !queue_empty;
  assign cand_pair   = issue_pair;
  assign cand_half   = !queue_empty && queue_head.half;

  // what a slot records of its sector
  assign issue_burst = queue_empty ? head.meta.burst : queue_head.burst;
  assign issue_epoch = queue_empty ? head.meta.epoch : queue_head.epoch;
  assign issue_addr  = queue_empty ? head.meta.addr : queue_head.addr;
  assign issue_pair  = !queue_empty && queue_head.pair;

  glg_port_freelist #(
      .N(SLOTS)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .take(issue),
      .avail(slot_avail),
      .head(slot),
      .give(rsp_valid),
      .give_idx(rsp.tag),
      .all_free(slots_all_free)
  );

  assign rsp_burst = slot_burst[rsp.tag];

  // sector address of every issued write, for the event of an error acknowledgement
  glg_sram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(ADDR_W)
  ) u_addr (
      .clk(clk),
      .wr_en(issue),
      .wr_addr(slot),
      .wr_data(issue_addr),
      .rd_en(rsp_valid),
      .rd_addr(rsp.tag),
      .rd_data(ack_addr)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_ack <= 1'b0;
    end else begin
      evt_ack <= rsp_valid && rsp.err;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      slot_burst[slot] <= issue_burst;
    end
  end

  // A compressed sector counts against its burst from the moment its first beat is taken,
  // so that the burst cannot complete while that beat waits for a partner or the encoder.
  assign add_valid = plain_issue || (pack_fire && !partner);

  // burst completion, counts and flags set up when the burst is allocated
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int unsigned i = 0; i < BURSTS; i++) begin
        pending[i] <= pending[i] + PENDING_W'(add_valid && head.meta.burst == BURST_W'(i))
            - PENDING_W'(rsp_valid && rsp_burst == BURST_W'(i));
      end
      if (load_fire) begin
        pending[order_alloc_idx] <= '0;
      end
    end
  end

  // an atomic answered by the port returns zero on BUSER
  always_ff @(posedge clk) begin
    if (load_fire) begin
      is_atomic[order_alloc_idx] <= load_atomic && !load_bad;
    end
    if (local_fire) begin
      is_atomic[head.meta.burst] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_all <= '0;
      any_decerr <= '0;
      any_slverr <= '0;
    end else begin
      if (pop) begin
        if (head.meta.last) begin
          issued_all[head.meta.burst] <= 1'b1;
        end
        if (local_fire && head.map.decerr) begin
          any_decerr[head.meta.burst] <= 1'b1;
        end
        if (local_fire && !head.map.decerr) begin
          any_slverr[head.meta.burst] <= 1'b1;
        end
      end
      if (rsp_valid && rsp.err) begin
        any_slverr[rsp_burst] <= 1'b1;
      end
      if (load_fire) begin
        issued_all[order_alloc_idx] <= 1'b0;
        any_decerr[order_alloc_idx] <= 1'b0;
        any_slverr[order_alloc_idx] <= 1'b0;
      end
    end
  end

  // frame parity of every slot sent to a partition, and whether it carries a pair
  logic [SLOTS-1:0] slot_parity;
  logic [SLOTS-1:0] slot_pair;

  always_ff @(posedge clk) begin
    if (issue) begin
      slot_parity[slot] <= issue_epoch;
      slot_pair[slot]   <= issue_pair;
    end
  end

  assign done_local = local_fire;
  assign done_local_parity = head.meta.epoch;
  assign done_rsp = rsp_valid;
  assign done_rsp_parity = slot_parity[rsp.tag];
  assign done_pair = rsp_valid && slot_pair[rsp.tag];
  assign done_pair_parity = slot_parity[rsp.tag];

  always_comb begin
    for (int unsigned i = 0; i < BURSTS; i++) begin
      done[i] = issued_all[i] && pending[i] == '0;
    end
  end

  // old values of atomics, read when the response is chosen
  glg_sram_1r1w #(
      .DEPTH(BURSTS),
      .WIDTH(BUSER_W)
  ) u_old (
      .clk(clk),
      .wr_en(rsp_valid),
      .wr_addr(rsp_burst),
      .wr_data(rsp.old),
      .rd_en(sel_fire),
      .rd_addr(sel_idx),
      .rd_data(old_data)
  );

  // response pipe and registered write response channel
  assign s1_move   = !bvalid || bready;
  assign sel_ready = !s1_valid || s1_move;
  assign sel_fire  = sel_valid && sel_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_id <= '0;
      s1_resp <= '0;
      s1_atomic <= 1'b0;
    end else if (sel_ready) begin
      s1_valid <= sel_valid;
      if (sel_valid) begin
        s1_id <= sel_id;
        s1_resp <= any_decerr[sel_idx] ? RESP_DECERR :
            any_slverr[sel_idx] ? RESP_SLVERR : RESP_OKAY;
        s1_atomic <= is_atomic[sel_idx];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      buser <= '0;
    end else if (s1_move) begin
      bvalid <= s1_valid;
      if (s1_valid) begin
        bid   <= s1_id;
        bresp <= s1_resp;
        buser <= s1_atomic ? old_data : '0;
      end
    end
  end

  assign idle = !gen_valid && mapq_drained && pack_idle && order_idle && slots_all_free &&
      !s1_valid && !bvalid;

endmodule
