module glg_port_rd_chk
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // pairing
    input logic hold_valid,
    input logic hold_comp,
    input logic hold_decerr,
    input logic rob_alloc,
    input logic pair,
    input logic hold_last,
    input logic [$clog2(OUTSTANDING)-1:0] hold_burst,
    input logic [$clog2(OUTSTANDING)-1:0] head_burst,

    // slots
    input logic [OUTSTANDING-1:0] slot_free,
    input logic [OUTSTANDING-1:0] slot_filled,
    input logic [OUTSTANDING-1:0] slot_pair,
    input logic [OUTSTANDING-1:0] slot_decerr,
    input logic alloc_fire,
    input logic [TAG_W-1:0] alloc_slot,
    input logic alloc_pair,
    input logic rsp_valid,
    input logic [TAG_W-1:0] rsp_tag,
    input logic beat_read,
    input logic [TAG_W-1:0] beat_slot,
    input logic slot_give,
    input logic [TAG_W-1:0] slot_give_idx,

    // read data channel
    input logic decode_valid,
    input logic rvalid,
    input logic r_from_ram,

    // sectors done
    input logic done_rsp,
    input logic done_rsp_parity,
    input logic done_pair,
    input logic done_pair_parity
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // beats read from each slot since it was allocated
  logic [OUTSTANDING-1:0][1:0] served;
  logic [1:0] give_served;

  assign give_served = served[slot_give_idx] + 2'(beat_read && beat_slot == slot_give_idx);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served <= '0;
    end else begin
      if (beat_read) begin
        served[beat_slot] <= served[beat_slot] + 1'b1;
      end
      if (alloc_fire) begin
        served[alloc_slot] <= '0;
      end
    end
  end

  // only a compressed beat waits for its partner, and a pair is two beats of one burst
  a_hold_compressed :
  assert property (hold_valid |-> hold_comp && !hold_decerr);
  a_pair_one_burst :
  assert property (rob_alloc && pair |-> !hold_last && hold_burst == head_burst);

  // a response comes only for a slot sent to a partition and not yet answered
  a_rsp_in_flight :
  assert property (rsp_valid |-> !slot_free[rsp_tag] && !slot_filled[rsp_tag]
      && !slot_decerr[rsp_tag]);

  // a pair slot serves exactly two beats and any other slot one
  a_slot_beats :
  assert property (slot_give |-> give_served == (slot_pair[slot_give_idx] ? 2'd2 : 2'd1));
  a_slot_no_third_beat :
  assert property (beat_read |-> served[beat_slot] < (slot_pair[beat_slot] ? 2'd2 : 2'd1));
  a_alloc_free :
  assert property (alloc_fire |-> slot_free[alloc_slot]);

  // the ram's output register holds one beat, for the R channel or for the decoder
  a_ram_output_once :
  assert property (decode_valid |-> !(rvalid && r_from_ram));

  // a pair's response finishes both beats in one frame
  a_pair_done :
  assert property (done_pair |-> done_rsp && done_pair_parity == done_rsp_parity);

  pair_allocated :
  cover property (alloc_fire && alloc_pair);
  pair_behind_stall :
  cover property (decode_valid && rvalid);

endmodule

bind glg_port_rd glg_port_rd_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .hold_valid(hold_valid),
    .hold_comp(hold.map.comp),
    .hold_decerr(hold.map.decerr),
    .rob_alloc(rob_alloc),
    .pair(pair),
    .hold_last(hold.meta.last),
    .hold_burst(hold.meta.burst),
    .head_burst(head.meta.burst),
    .slot_free(u_rob.u_free.free),
    .slot_filled(u_rob.filled),
    .slot_pair(u_rob.pair),
    .slot_decerr(u_rob.decerr),
    .alloc_fire(u_rob.alloc_fire),
    .alloc_slot(u_rob.alloc_slot),
    .alloc_pair(u_rob.alloc_pair),
    .rsp_valid(rsp_valid),
    .rsp_tag(rsp.tag),
    .beat_read(u_rob.can_read),
    .beat_slot(u_rob.cur_head),
    .slot_give(u_rob.free_valid),
    .slot_give_idx(u_rob.free_slot),
    .decode_valid(u_rob.decode_valid),
    .rvalid(rvalid),
    .r_from_ram(u_rob.r_from_ram),
    .done_rsp(done_rsp),
    .done_rsp_parity(done_rsp_parity),
    .done_pair(done_pair),
    .done_pair_parity(done_pair_parity)
);
