module glg_axi_port_chk
  import glg_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic awvalid,
    input logic awready,
    input logic [ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [AWUSER_W-1:0] awuser,
    input logic wvalid,
    input logic wready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic [ID_W-1:0] bid,
    input logic [1:0] bresp,
    input logic [BUSER_W-1:0] buser,
    input logic arvalid,
    input logic arready,
    input logic [ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic rvalid,
    input logic rready,
    input logic [ID_W-1:0] rid,
    input logic [DATA_W-1:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic [RUSER_W-1:0] ruser,

    // sector side
    input logic rd_req_valid,
    input logic rd_req_ready,
    input sreq_t rd_req,
    input logic wr_req_valid,
    input logic wr_req_ready,
    input sreq_t wr_req,
    input logic wr_req_comp,
    input logic wr_req_pair,
    input logic rrsp_valid,
    input logic rrsp_ready,
    input logic [PORT_W-1:0] rrsp_port,
    input logic [TAG_W-1:0] rrsp_tag,
    input logic wrsp_valid,
    input logic wrsp_ready,
    input logic [PORT_W-1:0] wrsp_port,
    input logic [TAG_W-1:0] wrsp_tag,

    // decoders
    input logic map_rd_in_valid,
    input logic map_rd_out_valid,
    input logic map_wr_in_valid,
    input logic map_wr_out_valid,

    // internal queues and lists
    input logic rd_mapq_overflow,
    input logic wr_mapq_overflow,
    input logic rob_double_free,
    input logic wslot_double_free,
    input logic rd_order_double_free,
    input logic wr_order_double_free,

    // write data buffer: beats held, and those of them not yet issued
    input logic [4:0] w_held,
    input logic [4:0] w_waiting,

    // compressed writes: pairs formed, encoded halves held, and encoder output
    input logic pair_form,
    input logic pair_open_last,
    input logic pair_same_burst,
    input logic pack_push,
    input logic pack_full,
    input logic enc_valid,
    input logic enc_due,
    input logic [BE_DONE_N-1:0] be_done,
    input logic [BE_DONE_N-1:0] be_done_parity,

    // sectors in flight
    input logic [1:0] inflight,
    input logic engines_idle,

    // class change
    input logic want_rsv,
    input logic mode_rsv,
    input logic accept,
    input logic old_idle,
    input logic be_w_take,
    input logic rsv_w_take,
    input logic be_resp_valid,
    input logic rsv_resp_valid,
    input logic rsv_chain_valid
);

  localparam int IDS = 1 << ID_W;

  // A $past value in the first cycle after a reset of one cycle still comes from before the
  // reset, so the properties that sample the cycle before are off in that cycle.
  logic past_rst_n;

  always_ff @(posedge clk) begin
    past_rst_n <= rst_n;
  end

  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;
  logic rd_req_fire;
  logic wr_req_fire;

  assign ar_fire = arvalid && arready;
  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign r_fire = rvalid && rready;
  assign b_fire = bvalid && bready;
  assign rd_req_fire = rd_req_valid && rd_req_ready;
  assign wr_req_fire = wr_req_valid && wr_req_ready;

  // read bursts per id, and the burst being returned
  int unsigned rd_len_q[IDS][$];
  int unsigned wr_count[IDS];
  int unsigned wr_beats_owed;
  logic r_in_burst;
  logic [ID_W-1:0] r_cur_id;
  int unsigned r_beat;
  int unsigned r_len;
  int unsigned r_cur_len;
  logic r_known;
  logic r_same_id;
  logic r_last_ok;
  logic b_known;

  always_comb begin
    r_known = r_in_burst || rd_len_q[rid].size() != 0;
    r_same_id = !r_in_burst || rid == r_cur_id;
    r_len = r_in_burst ? r_cur_len : (rd_len_q[rid].size() != 0 ? rd_len_q[rid][0] : 0);
    r_last_ok = rlast == ((r_in_burst ? r_beat : 0) == r_len);
    b_known = wr_count[bid] != 0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        rd_len_q[i].delete();
        wr_count[i] <= 0;
      end
      r_in_burst <= 1'b0;
      r_cur_id <= '0;
      r_beat <= 0;
      r_cur_len <= 0;
      wr_beats_owed <= 0;
    end else begin
      if (ar_fire) begin
        rd_len_q[arid].push_back(int'(arlen));
      end
      if (r_fire && r_known) begin
        if (!r_in_burst) begin
          void'(rd_len_q[rid].pop_front());
          r_cur_id <= rid;
          r_cur_len <= r_len;
          r_beat <= 1;
          r_in_burst <= !rlast;
        end else begin
          r_beat <= r_beat + 1;
          r_in_burst <= !rlast;
        end
      end
      if (aw_fire && !(b_fire && bid == awid)) begin
        wr_count[awid] <= wr_count[awid] + 1;
      end else if (b_fire && b_known && !(aw_fire && bid == awid)) begin
        wr_count[bid] <= wr_count[bid] - 1;
      end
      if (b_fire && b_known && aw_fire && bid != awid) begin
        wr_count[bid] <= wr_count[bid] - 1;
      end
      wr_beats_owed <= wr_beats_owed + (aw_fire ? int'(awlen) + 1 : 0) - (w_fire ? 1 : 0);
    end
  end

  // bursts still owed a response, and w beats owed per class
  localparam int OPEN_W = 16;

  logic [OPEN_W-1:0] open_bursts;
  logic [OPEN_W-1:0] rsv_w_owed;
  logic [OPEN_W-1:0] be_w_owed;
  logic [OPEN_W-1:0] aw_beats;

  assign aw_beats = aw_fire ? OPEN_W'(awlen) + 1'b1 : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_bursts <= '0;
      rsv_w_owed  <= '0;
      be_w_owed   <= '0;
    end else begin
      open_bursts <= open_bursts + OPEN_W'(ar_fire) + OPEN_W'(aw_fire) - OPEN_W'(r_fire && rlast)
          - OPEN_W'(b_fire);
      rsv_w_owed <= rsv_w_owed + (mode_rsv ? aw_beats : '0) - OPEN_W'(w_fire && rsv_w_owed != '0);
      be_w_owed <= be_w_owed + (mode_rsv ? '0 : aw_beats) - OPEN_W'(w_fire && rsv_w_owed == '0);
    end
  end

  // outstanding sector tags
  logic [OUTSTANDING-1:0] rd_tag_busy;
  logic [OUTSTANDING-1:0] wr_tag_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_tag_busy <= '0;
      wr_tag_busy <= '0;
    end else begin
      if (rd_req_fire) begin
        rd_tag_busy[rd_req.tag] <= 1'b1;
      end
      if (rrsp_valid) begin
        rd_tag_busy[rrsp_tag] <= 1'b0;
      end
      if (wr_req_fire) begin
        wr_tag_busy[wr_req.tag] <= 1'b1;
      end
      if (wrsp_valid) begin
        wr_tag_busy[wrsp_tag] <= 1'b0;
      end
    end
  end

  // decoder latency
  logic [CUBE_MAP_LAT-1:0] map_rd_pipe;
  logic [CUBE_MAP_LAT-1:0] map_wr_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_rd_pipe <= '0;
      map_wr_pipe <= '0;
    end else begin
      map_rd_pipe <= {map_rd_pipe[CUBE_MAP_LAT-2:0], map_rd_in_valid};
      map_wr_pipe <= {map_wr_pipe[CUBE_MAP_LAT-2:0], map_wr_in_valid};
    end
  end

  // subordinate channels hold their payload until taken
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast, ruser}
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp, buser}
  ));
  a_rd_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ));
  a_wr_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req
  ));
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, arready, bvalid, rvalid, rd_req_valid, wr_req_valid}
  ));

  // manager channels, checked so that a bench fault is not taken for a design fault
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awuser}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));

  // nothing is taken before the partitions are ready
  a_no_early_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      init_done && rst_n
  ) |-> !awready && !wready && !arready);
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> wr_beats_owed != 0);

  // responses only for requests, in order per id, bursts never interleaved
  a_r_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> r_known);
  a_r_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> r_same_id);
  a_r_length :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && r_known |-> r_last_ok);
  a_b_requested :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> b_known);

  // sector tags are unique while in flight and come back once
  a_rd_req_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_req_valid |-> rd_req.port == PORT_W'(PORT) && !rd_req.internal);
  a_wr_req_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid |-> wr_req.port == PORT_W'(PORT) && !wr_req.internal);
  a_rd_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_fire |-> !rd_tag_busy[rd_req.tag]);
  a_wr_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_fire |-> !wr_tag_busy[wr_req.tag]);

  // each stream carries one direction
  a_rd_req_kind :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> rd_req.kind == REQ_READ);
  a_wr_req_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid |-> wr_req.kind inside {REQ_WRITE, REQ_ATOMIC});

  // only a dram-space sector names a slice
  a_rd_req_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_req_valid |-> rd_req.dram || rd_req.slice == '0);
  a_wr_req_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid |-> wr_req.dram || wr_req.slice == '0);

  a_rrsp_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    rrsp_valid |-> rd_tag_busy[rrsp_tag] && rrsp_port == PORT_W'(PORT) && rrsp_ready);
  a_wrsp_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrsp_valid |-> wr_tag_busy[wrsp_tag] && wrsp_port == PORT_W'(PORT) && wrsp_ready);

  // decoders have a fixed latency and no stall
  a_map_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    map_rd_out_valid == map_rd_pipe[CUBE_MAP_LAT-1]);
  a_map_wr_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    map_wr_out_valid == map_wr_pipe[CUBE_MAP_LAT-1]);

  // queues never overflow and lists never take an index twice
  a_rd_mapq :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_mapq_overflow);
  a_wr_mapq :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_mapq_overflow);
  a_rob_free :
  assert property (@(posedge clk) disable iff (!rst_n) !rob_double_free);
  a_wslot_free :
  assert property (@(posedge clk) disable iff (!rst_n) !wslot_double_free);
  a_rd_order_free :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_order_double_free);
  a_wr_order_free :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_order_double_free);

  // issued beats in the buffer are exactly those in the write sector skid
  a_w_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_held >= w_waiting && w_held - w_waiting <= 5'd2
    && (w_held == w_waiting || wr_req_valid));

  // A compressed sector is a pair with every strobe set, or one whole half. Pairs never
  // span two bursts, and their acknowledgement completes both beats at once.
  localparam logic [STRB_W-1:0] HALF_LOW = STRB_W'({(STRB_W / HALVES) {1'b1}});

  a_wr_pair_strb :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid && wr_req_pair |-> wr_req_comp && wr_req.strb == '1);
  a_wr_comp_strb :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid && wr_req_comp |-> wr_req.kind == REQ_WRITE && wr_req.dram
    && wr_req.strb inside {'1, HALF_LOW, ~HALF_LOW});
  a_wr_pair_one_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    pair_form |-> pair_same_burst && !pair_open_last);
  a_wr_pack_room :
  assert property (@(posedge clk) disable iff (!rst_n) pack_push |-> !pack_full);
  a_wr_enc_latency :
  assert property (@(posedge clk) disable iff (!rst_n) enc_valid == enc_due);
  a_wr_pair_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_done[BE_DONE_WR_PAIR] |-> be_done[BE_DONE_WR_RSP]
    && be_done_parity[BE_DONE_WR_PAIR] == be_done_parity[BE_DONE_WR_RSP]);

  wr_pair_sent :
  cover property (@(posedge clk) disable iff (!rst_n) wr_req_fire && wr_req_pair);
  wr_half_sent :
  cover property (@(posedge clk) disable iff (!rst_n) wr_req_fire && wr_req_comp && !wr_req_pair);

  // an idle port has no sector in flight
  a_idle_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) engines_idle |-> inflight == '0);

  // A new class takes addresses only once every burst of the old one has its response. The old
  // engine must already be idle in the first cycle with no burst open, since the switch is timed
  // from the last response at the pins.
  a_class_old_handshake :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    (ar_fire || aw_fire) && want_rsv != mode_rsv |-> $past(
      want_rsv
  ) == mode_rsv);
  a_class_switch_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) mode_rsv != $past(
      mode_rsv
  ) |-> $past(
      open_bursts
  ) == '0 && $past(
      old_idle
  ));
  a_class_drain_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
    want_rsv != mode_rsv && !accept && open_bursts == '0 |-> old_idle);
  a_class_one_engine :
  assert property (@(posedge clk) disable iff (!rst_n) mode_rsv ? !be_resp_valid : !rsv_resp_valid);

  // w beats follow their aws, so each goes to the engine of its aw's class
  a_w_owner_single :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_w_owed == '0 || be_w_owed == '0);
  a_w_rsv_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_fire && rsv_w_owed != '0 |-> rsv_w_take && !be_w_take);
  a_w_be_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_fire && be_w_owed != '0 |-> be_w_take && !rsv_w_take);

  // the first reserved ar after best effort never continues an older burst
  a_class_no_chain :
  assert property (@(posedge clk) disable iff (!rst_n) !mode_rsv |-> !rsv_chain_valid);

  class_switch :
  cover property (@(posedge clk) disable iff (!rst_n || !past_rst_n) mode_rsv != $past(mode_rsv));
  rsv_w_after_change :
  cover property (@(posedge clk) disable iff (!rst_n)
    w_fire && rsv_w_owed != '0 && want_rsv != mode_rsv);
  be_w_after_change :
  cover property (@(posedge clk) disable iff (!rst_n)
    w_fire && be_w_owed != '0 && want_rsv != mode_rsv);
  ar_waits_for_class :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && want_rsv != mode_rsv && !accept);

endmodule

bind glg_axi_port glg_axi_port_chk #(
    .PORT(PORT)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .awvalid(awvalid),
    .awready(awready),
    .awid(awid),
    .awaddr(awaddr),
    .awlen(awlen),
    .awsize(awsize),
    .awburst(awburst),
    .awuser(awuser),
    .wvalid(wvalid),
    .wready(wready),
    .wdata(wdata),
    .wstrb(wstrb),
    .wlast(wlast),
    .bvalid(bvalid),
    .bready(bready),
    .bid(bid),
    .bresp(bresp),
    .buser(buser),
    .arvalid(arvalid),
    .arready(arready),
    .arid(arid),
    .araddr(araddr),
    .arlen(arlen),
    .arsize(arsize),
    .arburst(arburst),
    .rvalid(rvalid),
    .rready(rready),
    .rid(rid),
    .rdata(rdata),
    .rresp(rresp),
    .rlast(rlast),
    .ruser(ruser),
    .rd_req_valid(rd_req.valid),
    .rd_req_ready(rd_req.ready),
    .rd_req(rd_req.req),
    .wr_req_valid(wr_req.valid),
    .wr_req_ready(wr_req.ready),
    .wr_req(wr_req.req),
    .wr_req_comp(u_be.wr_out.comp),
    .wr_req_pair(u_be.wr_out.pair),
    .rrsp_valid(rrsp.valid),
    .rrsp_ready(rrsp.ready),
    .rrsp_port(rrsp.rsp.port),
    .rrsp_tag(rrsp.rsp.tag),
    .wrsp_valid(wrsp.valid),
    .wrsp_ready(wrsp.ready),
    .wrsp_port(wrsp.rsp.port),
    .wrsp_tag(wrsp.rsp.tag),
    .map_rd_in_valid(u_map_rd.in_valid),
    .map_rd_out_valid(u_map_rd.out_valid),
    .map_wr_in_valid(u_map_wr.in_valid),
    .map_wr_out_valid(u_map_wr.out_valid),
    .rd_mapq_overflow(u_be.u_rd.u_mapq.u_mapq.push && u_be.u_rd.u_mapq.u_mapq.full),
    .wr_mapq_overflow(u_be.u_wr.u_mapq.u_mapq.push && u_be.u_wr.u_mapq.u_mapq.full),
    .rob_double_free(u_be.u_rd.u_rob.u_free.give && u_be.u_rd.u_rob.u_free.all_free),
    .wslot_double_free(u_be.u_wr.u_free.give && u_be.u_wr.u_free.all_free),
    .rd_order_double_free(u_be.u_rd.u_order.u_free.give && u_be.u_rd.u_order.u_free.all_free),
    .wr_order_double_free(u_be.u_wr.u_order.u_free.give && u_be.u_wr.u_order.u_free.all_free),
    .w_held(5'(u_be.w_held)),
    .w_waiting(5'(u_be.w_waiting)),
    .pair_form(u_be.u_wr.pair_fire),
    .pair_open_last(u_be.u_wr.open.meta.last),
    .pair_same_burst(u_be.u_wr.open.meta.burst == u_be.u_wr.head.meta.burst),
    .pack_push(u_be.pack_push),
    .pack_full(!u_be.pack_room),
    .enc_valid(u_be.enc_valid),
    .enc_due(u_be.u_wr.enc_pipe[glg_pkg::BFP_ENC_LAT-1]),
    .be_done(be_done),
    .be_done_parity(be_done_parity),
    .inflight(inflight),
    .engines_idle(be_idle && rsv_idle && u_inflight.rsv_pipe == '0),
    .want_rsv(want_rsv),
    .mode_rsv(mode_rsv),
    .accept(accept),
    .old_idle(old_idle),
    .be_w_take(u_be.w_push),
    .rsv_w_take(u_rsv.wvalid && u_rsv.wready),
    .be_resp_valid(be_rvalid || be_bvalid),
    .rsv_resp_valid(rsv_rvalid || rsv_bvalid),
    .rsv_chain_valid(u_rsv.u_rd_front.chain_valid)
);
