module glg_rsv_rd_front_chk
  import glg_pkg::*;
  import glg_rsv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic frame_parity,
    input logic arvalid,
    input logic [SADDR_W-1:0] ar_saddr,
    input logic [7:0] arlen,
    input logic take,
    input logic head_valid,
    input logic head_first,
    input logic head_last,
    input logic head_epoch,
    input logic [SADDR_W-1:0] head_saddr,
    input logic head_open,
    input logic head_guess,
    input logic pend_active,
    input logic chain,
    input logic [SADDR_W-1:0] chain_base,
    input logic agu_busy,
    input logic agu_guess,
    input logic [CUBE_MAP_LAT-1:0] flight_guess,
    input logic [DEC_CNT_W-1:0] count,
    input logic [DEC_CNT_W-1:0] pend_count,
    input logic [DEC_CNT_W-1:0] guess_count
);

  // the ar taken with a first sector is the one that sector was decoded for
  a_first_matches_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && head_first |-> arvalid && head_saddr == ar_saddr);

  a_open_matches_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && head_valid && head_first && head_open |-> head_saddr == ar_saddr);

  // guesses
  a_guess_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_guess |-> chain && !pend_active && head_saddr == chain_base);

  a_guess_single :
  assert property (@(posedge clk) disable iff (!rst_n) head_guess |-> head_first && head_last);

  a_guess_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && head_guess |-> arlen == '0 && head_epoch == frame_parity);

  a_no_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
    !chain |-> guess_count == '0 && flight_guess == '0 && !(agu_busy && agu_guess));

  // queue tail groups
  a_tail :
  assert property (@(posedge clk) disable iff (!rst_n) pend_count + guess_count <= count);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEC_CNT_W'($unsigned(DEC_DEPTH)));

endmodule

bind glg_rsv_rd_front glg_rsv_rd_front_chk u_glg_rsv_rd_front_chk (
    .clk(clk),
    .rst_n(rst_n),
    .frame_parity(frame_parity),
    .arvalid(arvalid),
    .ar_saddr(araddr[ADDR_W-1:SECTOR_LOG2]),
    .arlen(arlen),
    .take(take),
    .head_valid(head_valid),
    .head_first(head.beat.first),
    .head_last(head.beat.last),
    .head_epoch(head.beat.epoch),
    .head_saddr(head.beat.saddr),
    .head_open(head_open),
    .head_guess(q_head_guess),
    .pend_active(pend_active),
    .chain(chain),
    .chain_base(chain_base),
    .agu_busy(agu_busy),
    .agu_guess(agu_guess),
    .flight_guess(flight_guess & flight_valid),
    .count(q_count),
    .pend_count(u_queue.pend_count),
    .guess_count(u_queue.guess_count)
);
