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
    input logic [BEAT_BYTES_W-1:0] alloc_bytes,
    input logic [BURST_W-1:0] alloc_burst,
    input logic alloc_decerr,

    // sector responses
    input logic rsp_valid,
    input logic [TAG_W-1:0] rsp_tag,
    input logic rsp_err,
    input logic rsp_poison,
    input logic [DATA_W-1:0] rsp_data,

    // first beat of a burst has its data
    output logic first_fill,
    output logic [BURST_W-1:0] first_fill_burst,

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

  // slot state
  logic [SLOTS-1:0] filled;
  logic [SLOTS-1:0] last;
  logic [SLOTS-1:0] has_next;
  logic [SLOTS-1:0] is_first;
  logic [SLOTS-1:0] poison;
  logic [SLOTS-1:0][TAG_W-1:0] next;
  logic [SLOTS-1:0][AXI_RESP_W-1:0] resp;
  logic [SLOTS-1:0][BEAT_BYTES_W-1:0] bytes;
  logic [SLOTS-1:0][BURST_W-1:0] burst_of;
  logic [TAG_W-1:0] tail;

  logic alloc_fire;
  logic free_valid;
  logic [TAG_W-1:0] free_slot;
  logic slots_all_free;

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

  // read data channel, whose data is the ram's output
  logic [DATA_W-1:0] ram_data;
  logic data_keep;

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
      if (can_read) begin
        filled[cur_head] <= 1'b0;
      end
    end
  end

  // slot contents, written before the slot is filled
  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      poison[alloc_slot] <= 1'b0;
      resp[alloc_slot] <= alloc_decerr ? RESP_DECERR : RESP_OKAY;
      bytes[alloc_slot] <= alloc_bytes;
      burst_of[alloc_slot] <= alloc_burst;
      if (!alloc_first) begin
        next[tail] <= alloc_slot;
      end
    end
    if (rsp_valid) begin
      resp[rsp_tag]   <= rsp_err ? RESP_SLVERR : RESP_OKAY;
      poison[rsp_tag] <= rsp_poison;
    end
  end

  assign first_fill = rsp_valid && is_first[rsp_tag];
  assign first_fill_burst = burst_of[rsp_tag];

  // The ram's output register is the R channel's data register. It is read only when the
  // channel is free or its beat is taken, and holds its word in between.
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

  // walk the slots of the current burst
  assign head_filled = filled[cur_head];
  assign head_last = last[cur_head];
  assign head_has_next = has_next[cur_head];
  assign head_next = next[cur_head];
  assign can_read = cur_valid && !cur_wait && head_filled && (!rvalid || rready);
  assign advance_wait = cur_valid && cur_wait && head_has_next;
  assign next_burst_take = next_burst_valid && ((can_read && head_last) || !cur_valid);
  assign next_ready = !next_burst_valid || next_burst_take;

  // a slot is released once the walk has moved past it
  assign free_valid = (can_read && (head_last || head_has_next)) || advance_wait;
  assign free_slot = cur_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur_wait <= 1'b0;
      cur_id <= '0;
      cur_head <= '0;
    end else if (can_read) begin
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

  // read data channel, with zero data for decode errors and an empty channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      rid <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      ruser <= '0;
      rbytes <= '0;
      data_keep <= 1'b0;
    end else if (!rvalid || rready) begin
      rvalid <= can_read;
      data_keep <= can_read && resp[cur_head] != RESP_DECERR;
      if (can_read) begin
        rid <= cur_id;
        rresp <= resp[cur_head];
        rlast <= head_last;
        ruser <= poison[cur_head];
        rbytes <= bytes[cur_head];
      end
    end
  end

  assign rdata = data_keep ? ram_data : '0;

  assign idle  = slots_all_free && !cur_valid && !next_burst_valid && !rvalid;

endmodule
