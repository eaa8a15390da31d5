module glg_rsv_rd_front_chk
  import glg_pkg::*;
  import glg_rsv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic frame_parity,
    input logic arvalid,
    input logic [SADDR_W-1:0] ar_saddr,
    input logic take,
    input logic head_valid,
    input logic head_first,
    input logic head_epoch,
    input logic [SADDR_W-1:0] head_saddr,
    input logic head_open,
    input logic [7:0] cur_left,
    input logic [7:0] gen_commit,
    input logic commit_epoch,
    input logic pend_active,
    input logic chain_valid,
    input logic [SADDR_W-1:0] chain_base,
    input logic cont_q,
    input logic flip,
    input logic flush,
    input logic rewind,
    input logic run_on,
    input logic agu_busy,
    input logic push,
    input logic push_spec,
    input logic push_epoch,
    input logic [CUBE_MAP_LAT-1:0] flight_valid,
    input logic [CUBE_MAP_LAT-1:0] flight_spec,
    input logic [DEC_CNT_W-1:0] count,
    input logic [DEC_CNT_W-1:0] spec_count
);

  localparam int DECODE_LAT = CUBE_MAP_LAT + 2;
  localparam int AGE_W = $clog2(DECODE_LAT + 1);
  localparam logic [AGE_W-1:0] AGE_FULL = AGE_W'($unsigned(DECODE_LAT));
  localparam logic [4:0] DEC_LIMIT = 5'($unsigned(DEC_DEPTH));

  logic boundary;
  logic hs;
  logic [DEC_CNT_W-1:0] flight_committed;
  logic [DEC_CNT_W-1:0] flight_count;
  logic [AGE_W-1:0] rewind_age;
  logic [AGE_W-1:0] flip_age;
  logic [AGE_W-1:0] ar_age;

  assign boundary = cur_left == '0;
  assign hs = take && boundary;

  always_comb begin
    flight_committed = '0;
    flight_count = '0;
    for (int i = 0; i < CUBE_MAP_LAT; i++) begin
      flight_committed = flight_committed + DEC_CNT_W'(flight_valid[i] && !flight_spec[i]);
      flight_count = flight_count + DEC_CNT_W'(flight_valid[i]);
    end
  end

  // cycles since the run was last restarted, the modes last flipped and the ar first showed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rewind_age <= '0;
      flip_age <= '0;
      ar_age <= '0;
    end else begin
      rewind_age <= rewind ? AGE_W'(1) : (rewind_age == AGE_FULL ? rewind_age : rewind_age + 1'b1);
      flip_age   <= flip ? AGE_W'(1) : (flip_age == AGE_FULL ? flip_age : flip_age + 1'b1);
      if (!arvalid || !enable || hs) begin
        ar_age <= '0;
      end else if (ar_age != AGE_FULL) begin
        ar_age <= ar_age + 1'b1;
      end
    end
  end

  // the ar taken with a first sector is the one that sector was decoded for
  a_first_matches_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && head_first |-> arvalid && head_saddr == ar_saddr && head_epoch == frame_parity);

  // every sector of a burst keeps the modes of its handshake, also across a frame start
  a_burst_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && !head_first |-> head_epoch == commit_epoch);

  a_open_matches_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && head_first && head_open |-> head_saddr == ar_saddr);

  // stream order: committed sectors, then uncommitted ones
  a_committed_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    9'(cur_left) == 9'(count - spec_count) + 9'(flight_committed) + 9'(gen_commit));

  a_boundary_uncommitted :
  assert property (@(posedge clk) disable iff (!rst_n) boundary |-> spec_count == count);

  a_committed_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    gen_commit != '0 |-> spec_count == '0 && (flight_valid & flight_spec) == '0);

  a_push_order :
  assert property (@(posedge clk) disable iff (!rst_n) push && !push_spec && !hs |-> spec_count == '0);

  a_push_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) push && push_spec |-> push_epoch == frame_parity);

  a_committed_source :
  assert property (@(posedge clk) disable iff (!rst_n) gen_commit != '0 |-> agu_busy || run_on);

  // ARREADY waits for the registered test, so no ar is taken in the first cycle it is valid
  a_ar_not_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) hs |-> ar_age != '0);

  a_handshake_no_flush :
  assert property (@(posedge clk) disable iff (!rst_n) hs |-> !flush);

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    spec_count <= count && 5'(count) + 5'(flight_count) <= DEC_LIMIT);

  // the run after the committed sectors starts at the chain base
  a_run_at_base :
  assert property (@(posedge clk) disable iff (!rst_n)
    boundary && head_valid && !pend_active |-> chain_valid && head_saddr == chain_base);

  // An ar found continuing in the cycle before finds its first sector decoded and open unless the
  // run restarted within the decode time, and any ar does so once it and the modes have been there
  // for the decode time. Both are judged on registered copies, because the ages are updated on the
  // same edge.
  logic continuing_fault;
  logic waiting_fault;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      continuing_fault <= 1'b0;
      waiting_fault <= 1'b0;
    end else begin
      continuing_fault <= boundary && enable && arvalid && cont_q && !pend_active && !flip &&
          rewind_age == AGE_FULL && !(head_valid && head_open);
      waiting_fault <= boundary && enable && arvalid && ar_age == AGE_FULL && !flip &&
          flip_age == AGE_FULL && !(head_valid && head_open);
    end
  end

  a_continuing_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !continuing_fault);

  a_waiting_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !waiting_fault);

  c_continuing_taken :
  cover property (@(posedge clk) disable iff (!rst_n) hs && !pend_active);

  c_pending_taken :
  cover property (@(posedge clk) disable iff (!rst_n) hs && pend_active);

  c_flip_with_run :
  cover property (@(posedge clk) disable iff (!rst_n) flip && spec_count != '0 && !pend_active);

endmodule

bind glg_rsv_rd_front glg_rsv_rd_front_chk u_glg_rsv_rd_front_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .frame_parity(frame_parity),
    .arvalid(arvalid),
    .ar_saddr(araddr[ADDR_W-1:SECTOR_LOG2]),
    .take(take),
    .head_valid(head_valid),
    .head_first(head.beat.first),
    .head_epoch(head.beat.epoch),
    .head_saddr(head.beat.saddr),
    .head_open(head_open),
    .cur_left(cur_left),
    .gen_commit(gen_commit),
    .commit_epoch(commit_epoch),
    .pend_active(pend_active),
    .chain_valid(chain_valid),
    .chain_base(chain_base),
    .cont_q(cont_q),
    .flip(flip),
    .flush(flush),
    .rewind(rewind),
    .run_on(run_on),
    .agu_busy(agu_busy),
    .push(push),
    .push_spec(push_spec),
    .push_epoch(push_data.beat.epoch),
    .flight_valid(flight_valid),
    .flight_spec(flight_spec),
    .count(q_count),
    .spec_count(q_spec)
);
