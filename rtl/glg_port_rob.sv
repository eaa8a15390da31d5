module glg_port_rob
  import glg_pkg::*;
#(
    parameter  int BURSTS  = 64,
    localparam int BURST_W = $clog2(BURSTS)
) (
    input logic clk,
    input logic rst_n,

    // slot allocation, one beat per cycle in issue order
    input logic alloc,
    output logic alloc_ready,
    output logic [TAG_W-1:0] alloc_slot,
    input logic alloc_first,
    input logic alloc_last,
    input logic alloc_pair,
    input logic [BEAT_BYTES_W-1:0] alloc_bytes,
    input logic [BEAT_BYTES_W-1:0] alloc_second_bytes,
    input logic [BURST_W-1:0] alloc_burst,
    input logic alloc_decerr,
    input logic alloc_comp,
    input logic alloc_half,
    input logic alloc_elem8,

    // sector responses
    input logic rsp_valid,
    input logic [TAG_W-1:0] rsp_tag,
    input logic rsp_err,
    input logic [HALVES-1:0] rsp_poison,
    input logic [DATA_W-1:0] rsp_data,

    // first beat of a burst has its data
    output logic first_fill,
    output logic [BURST_W-1:0] first_fill_burst,

    // bursts allowed to start on the read data channel
    output logic [BURSTS-1:0] may_start,

    // next burst to return
    input logic next_valid,
    output logic next_ready,
    input logic [ID_W-1:0] next_id,
    input logic [TAG_W-1:0] next_slot,

    // read data channel
    output logic rvalid,
    input logic rready,
    output logic [ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [AXI_RESP_W-1:0] rresp,
    output logic rlast,
    output logic [RUSER_W-1:0] ruser,
    output logic [BEAT_BYTES_W-1:0] rbytes,

    output logic idle
);

  localparam int SLOTS = OUTSTANDING;

  // A slot holds one sector request, which serves one beat or the two beats of a pair. The
  // first beat of a pair is never the last of its burst, and its partner reads the other half.
  logic [SLOTS-1:0] filled;
  logic [SLOTS-1:0] last;
  logic [SLOTS-1:0] has_next;
  logic [SLOTS-1:0] is_first;
  logic [SLOTS-1:0] pair;
  logic [SLOTS-1:0] decerr;
  logic [SLOTS-1:0] comp;
  logic [SLOTS-1:0] half;
  logic [SLOTS-1:0] elem8;
  logic [SLOTS-1:0] err;
  logic [SLOTS-1:0][HALVES-1:0] poison;
  logic [SLOTS-1:0][TAG_W-1:0] next;
  logic [SLOTS-1:0][BEAT_BYTES_W-1:0] bytes;
  logic [SLOTS-1:0][BEAT_BYTES_W-1:0] second_bytes;
  logic [SLOTS-1:0][BURST_W-1:0] burst_of;
  logic [TAG_W-1:0] tail;

  logic alloc_fire;
  logic next_take;
  logic free_valid;
  logic [TAG_W-1:0] free_slot;
  logic slots_all_free;

  // The burst that is still taking slots is held back from the R channel while an older burst
  // waits to start. Once on the channel it would wait for slots that only that older burst's
  // return can free.
  logic open;
  logic [BURST_W-1:0] open_burst;
  logic [TAG_W-1:0] open_head;
  logic [SLOTS-1:0] open_mask;
  logic [SLOTS-1:0] waiting;
  logic older_waiting;

  // burst being returned, and the one after it
  logic cur_valid;
  logic cur_wait;
  logic [ID_W-1:0] cur_id;
  logic [TAG_W-1:0] cur_head;
  logic next_burst_valid;
  logic [ID_W-1:0] next_burst_id;
  logic [TAG_W-1:0] next_burst_slot;
  logic next_burst_take;

  logic head_filled;
  logic head_last;
  logic head_has_next;
  logic [TAG_W-1:0] head_next;
  logic can_read;
  logic advance_wait;

  // beat of the head slot: the second beat of a pair once the first has been read
  logic cur_second;
  logic beat_slot_done;
  logic beat_last;
  logic beat_half;
  logic beat_comp;
  logic beat_poison;
  logic beat_keep;
  logic [AXI_RESP_W-1:0] beat_resp;
  logic [BEAT_BYTES_W-1:0] beat_bytes;

  // An uncompressed beat goes from the ram's output register straight to the R channel. A
  // compressed beat, and any beat queued behind one, waits a cycle in the decode stage.
  logic [DATA_W-1:0] ram_data;
  logic r_free;
  logic direct;
  logic out_room;
  logic r_from_ram;
  logic data_keep;
  logic decode_valid;
  logic [ID_W-1:0] decode_id;
  logic [AXI_RESP_W-1:0] decode_resp;
  logic decode_last;
  logic decode_poison;
  logic [BEAT_BYTES_W-1:0] decode_bytes;
  logic decode_keep;
  logic decode_comp;
  logic decode_half;
  logic decode_elem8;
  logic [HALF_W-1:0] decode_in;
  logic [DATA_W-1:0] decode_out;
  logic [DATA_W-1:0] decode_data;

  glg_port_freelist #(
      .N(SLOTS)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .take(alloc_fire),
      .avail(alloc_ready),
      .head(alloc_slot),
      .give(free_valid),
      .give_idx(free_slot),
      .all_free(slots_all_free)
  );

  assign alloc_fire = alloc && alloc_ready;

  // slot bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled <= '0;
      last <= '0;
      has_next <= '0;
      is_first <= '0;
      tail <= '0;
    end else begin
      if (alloc_fire) begin
        filled[alloc_slot] <= alloc_decerr;
        last[alloc_slot] <= alloc_last;
        has_next[alloc_slot] <= 1'b0;
        is_first[alloc_slot] <= alloc_first;
        tail <= alloc_slot;
        if (!alloc_first) begin
          has_next[tail] <= 1'b1;
        end
      end
      if (rsp_valid) begin
        filled[rsp_tag] <= 1'b1;
      end
      if (can_read && beat_slot_done) begin
        filled[cur_head] <= 1'b0;
      end
    end
  end

  // slot contents, written before the slot is filled
  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      pair[alloc_slot] <= alloc_pair;
      decerr[alloc_slot] <= alloc_decerr;
      comp[alloc_slot] <= alloc_comp;
      half[alloc_slot] <= alloc_half;
      elem8[alloc_slot] <= alloc_elem8;
      err[alloc_slot] <= 1'b0;
      poison[alloc_slot] <= '0;
      bytes[alloc_slot] <= alloc_bytes;
      second_bytes[alloc_slot] <= alloc_second_bytes;
      burst_of[alloc_slot] <= alloc_burst;
      if (!alloc_first) begin
        next[tail] <= alloc_slot;
      end
    end
    if (rsp_valid) begin
      err[rsp_tag] <= rsp_err;
      poison[rsp_tag] <= rsp_poison;
    end
  end

  assign first_fill = rsp_valid && is_first[rsp_tag];
  assign first_fill_burst = burst_of[rsp_tag];

  // burst taking slots, and the first slot of every burst not yet chosen
  assign next_take = next_valid && next_ready;
  assign open_mask = open ? SLOTS'(1) << open_head : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      open_burst <= '0;
      open_head <= '0;
      waiting <= '0;
      older_waiting <= 1'b0;
    end else begin
      if (alloc_fire) begin
        open <= !alloc_last;
      end
      if (alloc_fire && alloc_first) begin
        open_burst <= alloc_burst;
        open_head  <= alloc_slot;
      end
      if (next_take) begin
        waiting[next_slot] <= 1'b0;
      end
      if (alloc_fire && alloc_first) begin
        waiting[alloc_slot] <= 1'b1;
      end

      // A burst that gets its last slot now is counted at once, since it waits from the next
      // cycle on. A burst chosen now is still counted for a cycle, which only delays the next.
      older_waiting <= (waiting & ~open_mask) != '0 || (alloc_fire && alloc_last);
    end
  end

  assign may_start = open && older_waiting ? ~(BURSTS'(1) << open_burst) : '1;

  // The ram's output register is the R channel's data register for a beat that skips the
  // decode stage, and the decoder's input for one that does not. It is read again only once
  // its word has moved on, and holds it in between.
  glg_sram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(DATA_W)
  ) u_data (
      .clk(clk),
      .wr_en(rsp_valid),
      .wr_addr(rsp_tag),
      .wr_data(rsp_data),
      .rd_en(can_read),
      .rd_addr(cur_head),
      .rd_data(ram_data)
  );

  // walk the slots of the current burst, and the beats of each slot
  assign head_filled = filled[cur_head];
  assign head_last = last[cur_head];
  assign head_has_next = has_next[cur_head];
  assign head_next = next[cur_head];
  assign beat_slot_done = !pair[cur_head] || cur_second;
  assign beat_last = head_last && beat_slot_done;
  assign beat_bytes = cur_second ? second_bytes[cur_head] : bytes[cur_head];

  // a compressed beat sees only its own half's poison, and returns zero data when it is set
  assign beat_half = half[cur_head] ^ cur_second;
  assign beat_comp = comp[cur_head];
  assign beat_poison = beat_comp ? poison[cur_head][beat_half] : poison[cur_head] != '0;
  assign beat_keep = !decerr[cur_head] && !(beat_comp && beat_poison);

  always_comb begin
    if (decerr[cur_head]) begin
      beat_resp = RESP_DECERR;
    end else if (err[cur_head] || beat_poison) begin
      beat_resp = RESP_SLVERR;
    end else begin
      beat_resp = RESP_OKAY;
    end
  end

  // a beat leaves the walk when its stage has room and the ram's output register is free
  assign r_free = !rvalid || rready;
  assign direct = !beat_comp && !decode_valid && r_free;
  assign out_room = r_free || (!decode_valid && !r_from_ram);
  assign can_read = cur_valid && !cur_wait && head_filled && out_room;
  assign advance_wait = cur_valid && cur_wait && head_has_next;
  assign next_burst_take = next_burst_valid && ((can_read && beat_last) || !cur_valid);
  assign next_ready = !next_burst_valid || next_burst_take;

  // a slot is released once the walk has moved past its last beat
  assign free_valid = (can_read && beat_slot_done && (head_last || head_has_next)) || advance_wait;
  assign free_slot = cur_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur_wait <= 1'b0;
      cur_second <= 1'b0;
      cur_id <= '0;
      cur_head <= '0;
    end else if (can_read && !beat_slot_done) begin
      cur_second <= 1'b1;
    end else if (can_read) begin
      cur_second <= 1'b0;
      if (head_last) begin
        cur_valid <= next_burst_valid;
        cur_wait <= 1'b0;
        cur_id <= next_burst_id;
        cur_head <= next_burst_slot;
      end else if (head_has_next) begin
        cur_head <= head_next;
      end else begin
        cur_wait <= 1'b1;
      end
    end else if (advance_wait) begin
      cur_head <= head_next;
      cur_wait <= 1'b0;
    end else if (!cur_valid) begin
      cur_valid <= next_burst_valid;
      cur_wait <= 1'b0;
      cur_id <= next_burst_id;
      cur_head <= next_burst_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_burst_valid <= 1'b0;
      next_burst_id <= '0;
      next_burst_slot <= '0;
    end else if (next_valid && next_ready) begin
      next_burst_valid <= 1'b1;
      next_burst_id <= next_id;
      next_burst_slot <= next_slot;
    end else if (next_burst_take) begin
      next_burst_valid <= 1'b0;
    end
  end

  // decode stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_valid <= 1'b0;
    end else if (!decode_valid || r_free) begin
      decode_valid <= can_read && !direct;
    end
  end

  always_ff @(posedge clk) begin
    if ((!decode_valid || r_free) && can_read) begin
      decode_id <= cur_id;
      decode_resp <= beat_resp;
      decode_last <= beat_last;
      decode_poison <= beat_poison;
      decode_bytes <= beat_bytes;
      decode_keep <= beat_keep;
      decode_comp <= beat_comp;
      decode_half <= beat_half;
      decode_elem8 <= elem8[cur_head];
    end
  end

  assign decode_in = decode_half ? ram_data[DATA_W-1:HALF_W] : ram_data[HALF_W-1:0];

  glg_bfp_dec u_dec (
      .in_elem8 (decode_elem8),
      .in_half  (decode_in),
      .out_block(decode_out)
  );

  // read data channel, with zero data for decode errors, poisoned blocks and an empty channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      rid <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      ruser <= '0;
      rbytes <= '0;
      r_from_ram <= 1'b0;
      data_keep <= 1'b0;
    end else if (r_free) begin
      rvalid <= decode_valid || (can_read && direct);
      r_from_ram <= can_read && direct;
      data_keep <= can_read && direct && beat_keep;
      if (decode_valid) begin
        rid <= decode_id;
        rresp <= decode_resp;
        rlast <= decode_last;
        ruser <= decode_poison;
        rbytes <= decode_bytes;
      end else if (can_read) begin
        rid <= cur_id;
        rresp <= beat_resp;
        rlast <= beat_last;
        ruser <= beat_poison;
        rbytes <= beat_bytes;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_free && decode_valid) begin
      if (!decode_keep) begin
        decode_data <= '0;
      end else if (decode_comp) begin
        decode_data <= decode_out;
      end else begin
        decode_data <= ram_data;
      end
    end
  end

  assign rdata = r_from_ram ? (data_keep ? ram_data : '0) : decode_data;

  assign idle  = slots_all_free && !cur_valid && !next_burst_valid && !decode_valid && !rvalid;

endmodule
