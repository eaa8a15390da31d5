module glg_mss
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // axi4 subordinate ports, index p for port p
    input logic [NUM_PORTS-1:0] s_axi_awvalid,
    output logic [NUM_PORTS-1:0] s_axi_awready,
    input logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_awid,
    input logic [NUM_PORTS-1:0][ADDR_W-1:0] s_axi_awaddr,
    input logic [NUM_PORTS-1:0][AXI_LEN_W-1:0] s_axi_awlen,
    input logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0] s_axi_awsize,
    input logic [NUM_PORTS-1:0][AXI_BURST_W-1:0] s_axi_awburst,
    input logic [NUM_PORTS-1:0][AXI_CACHE_W-1:0] s_axi_awcache,
    input logic [NUM_PORTS-1:0][AWUSER_W-1:0] s_axi_awuser,
    input logic [NUM_PORTS-1:0] s_axi_wvalid,
    output logic [NUM_PORTS-1:0] s_axi_wready,
    input logic [NUM_PORTS-1:0][DATA_W-1:0] s_axi_wdata,
    input logic [NUM_PORTS-1:0][STRB_W-1:0] s_axi_wstrb,
    input logic [NUM_PORTS-1:0] s_axi_wlast,
    output logic [NUM_PORTS-1:0] s_axi_bvalid,
    input logic [NUM_PORTS-1:0] s_axi_bready,
    output logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_bid,
    output logic [NUM_PORTS-1:0][AXI_RESP_W-1:0] s_axi_bresp,
    output logic [NUM_PORTS-1:0][BUSER_W-1:0] s_axi_buser,
    input logic [NUM_PORTS-1:0] s_axi_arvalid,
    output logic [NUM_PORTS-1:0] s_axi_arready,
    input logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_arid,
    input logic [NUM_PORTS-1:0][ADDR_W-1:0] s_axi_araddr,
    input logic [NUM_PORTS-1:0][AXI_LEN_W-1:0] s_axi_arlen,
    input logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0] s_axi_arsize,
    input logic [NUM_PORTS-1:0][AXI_BURST_W-1:0] s_axi_arburst,
    input logic [NUM_PORTS-1:0][AXI_CACHE_W-1:0] s_axi_arcache,
    output logic [NUM_PORTS-1:0] s_axi_rvalid,
    input logic [NUM_PORTS-1:0] s_axi_rready,
    output logic [NUM_PORTS-1:0][ID_W-1:0] s_axi_rid,
    output logic [NUM_PORTS-1:0][DATA_W-1:0] s_axi_rdata,
    output logic [NUM_PORTS-1:0][AXI_RESP_W-1:0] s_axi_rresp,
    output logic [NUM_PORTS-1:0] s_axi_rlast,
    output logic [NUM_PORTS-1:0][RUSER_W-1:0] s_axi_ruser,

    // apb4 register port
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [REG_W-1:0] pwdata,
    input logic [REG_STRB_W-1:0] pstrb,
    output logic [REG_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    // radar timing engine
    input logic chirp_start,
    input logic frame_start,
    input logic [TIME_W-1:0] time_now,

    // dram channels, index c for channel c
    output logic [NUM_CHANS-1:0] dram_row_valid,
    output logic [NUM_CHANS-1:0][1:0] dram_row_cmd,
    output logic [NUM_CHANS-1:0][DRAM_BANK_W-1:0] dram_row_bank,
    output logic [NUM_CHANS-1:0][DRAM_ROW_W-1:0] dram_row_addr,
    output logic [NUM_CHANS-1:0] dram_col_valid,
    output logic [NUM_CHANS-1:0] dram_col_write,
    output logic [NUM_CHANS-1:0] dram_col_ap,
    output logic [NUM_CHANS-1:0][DRAM_BANK_W-1:0] dram_col_bank,
    output logic [NUM_CHANS-1:0][DRAM_COL_W-1:0] dram_col_addr,
    output logic [NUM_CHANS-1:0] dram_wvalid,
    output logic [NUM_CHANS-1:0][DATA_W-1:0] dram_wdata,
    output logic [NUM_CHANS-1:0][STRB_W-1:0] dram_wmask,
    output logic [NUM_CHANS-1:0][HALVES-1:0] dram_wpoison,
    input logic [NUM_CHANS-1:0] dram_rvalid,
    input logic [NUM_CHANS-1:0][DATA_W-1:0] dram_rdata,
    input logic [NUM_CHANS-1:0][HALVES-1:0] dram_rerr,

    // interrupts and the lockstep alarm
    output logic irq_error,
    output logic irq_deadline,
    output logic safety_alarm
);

  // timing engine inputs
  logic chirp_q;
  logic frame_q;
  logic [TIME_W-1:0] time_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chirp_q <= 1'b0;
      frame_q <= 1'b0;
      time_q  <= '0;
    end else begin
      chirp_q <= chirp_start;
      frame_q <= frame_start;
      time_q  <= time_now;
    end
  end

  glg_cfg_if cfg ();

  // port side links
  glg_sreq_if port_rd_req[NUM_PORTS] ();
  glg_sreq_if port_wr_req[NUM_PORTS] ();
  glg_rrsp_if port_rrsp[NUM_PORTS] ();
  glg_wrsp_if port_wrsp[NUM_PORTS] ();
  glg_rsv_port_if port_rsv_rd[NUM_PORTS] ();
  glg_rsv_port_if port_rsv_wr[NUM_PORTS] ();
  glg_rsv_rsp_if port_rsv_rsp[NUM_PORTS] ();

  // partition side links, flat for the crossbar
  glg_sreq_if xb_sp_lane[NUM_PARTS*QUADS] ();
  glg_sreq_if xb_dram_lane[NUM_CHANS] ();
  glg_rrsp_if xb_sp_rrsp[NUM_PARTS*QUADS] ();
  glg_wrsp_if xb_sp_wrsp[NUM_PARTS*QUADS] ();
  glg_rrsp_if xb_dram_rrsp[NUM_CHANS] ();
  glg_wrsp_if xb_dram_wrsp[NUM_CHANS] ();
  glg_rsv_lane_if xb_rsv_lane[NUM_PARTS*QUADS] ();
  glg_rsv_rsp_if xb_rsv_rsp[NUM_PARTS*QUADS] ();

  grant_t [NUM_PARTS-1:0] part_grant;
  grant_t [NUM_PARTS-1:0] port_grant;
  logic [NUM_PARTS-1:0][NUM_PORTS-1:0] part_owns;
  logic [NUM_PARTS-1:0][NUM_PORTS-1:0] port_owns;
  logic [NUM_PARTS-1:0] full_table;
  logic [NUM_PARTS-1:0] part_init_done;
  logic [NUM_PARTS-1:0] handover_busy;
  logic [NUM_PARTS-1:0] handover_done;
  logic [NUM_PARTS-1:0][WAYS-1:0] part_handover_ways;
  logic [NUM_PARTS-1:0][WAYS-1:0] handover_ways;
  logic [NUM_PORTS-1:0][1:0] port_inflight;
  logic [1:0] inflight;
  logic [1:0] inflight_any;
  event_t [NUM_PARTS-1:0] part_evt;
  event_t [NUM_CHANS-1:0] chan_evt;
  event_t [NUM_PORTS-1:0] port_evt;
  logic [NUM_PORTS-1:0][BEAT_BYTES_W-1:0] rd_bytes;
  logic [NUM_PORTS-1:0][BEAT_BYTES_W-1:0] wr_bytes;
  logic init_done;

  assign init_done = &part_init_done;

  // slot ownership seen from each port
  logic [NUM_PORTS-1:0][NUM_PARTS-1:0] port_owns_of;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_PARTS; k++) begin
        port_owns_of[p][k] = port_owns[k][p];
      end
    end
  end

  // Hand-over state to the ports and sectors in flight to the partitions, one register
  // each way. The ports see a refused way before any sector decoded with new modes books.
  always_comb begin
    inflight_any = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      inflight_any |= port_inflight[p];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handover_ways <= '0;
      inflight <= '0;
    end else begin
      handover_ways <= part_handover_ways;
      inflight <= inflight_any;
    end
  end

  // ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    glg_axi_port #(
        .PORT(p)
    ) u_port (
        .clk(clk),
        .rst_n(rst_n),
        .awvalid(s_axi_awvalid[p]),
        .awready(s_axi_awready[p]),
        .awid(s_axi_awid[p]),
        .awaddr(s_axi_awaddr[p]),
        .awlen(s_axi_awlen[p]),
        .awsize(s_axi_awsize[p]),
        .awburst(s_axi_awburst[p]),
        .awcache(s_axi_awcache[p]),
        .awuser(s_axi_awuser[p]),
        .wvalid(s_axi_wvalid[p]),
        .wready(s_axi_wready[p]),
        .wdata(s_axi_wdata[p]),
        .wstrb(s_axi_wstrb[p]),
        .wlast(s_axi_wlast[p]),
        .bvalid(s_axi_bvalid[p]),
        .bready(s_axi_bready[p]),
        .bid(s_axi_bid[p]),
        .bresp(s_axi_bresp[p]),
        .buser(s_axi_buser[p]),
        .arvalid(s_axi_arvalid[p]),
        .arready(s_axi_arready[p]),
        .arid(s_axi_arid[p]),
        .araddr(s_axi_araddr[p]),
        .arlen(s_axi_arlen[p]),
        .arsize(s_axi_arsize[p]),
        .arburst(s_axi_arburst[p]),
        .arcache(s_axi_arcache[p]),
        .rvalid(s_axi_rvalid[p]),
        .rready(s_axi_rready[p]),
        .rid(s_axi_rid[p]),
        .rdata(s_axi_rdata[p]),
        .rresp(s_axi_rresp[p]),
        .rlast(s_axi_rlast[p]),
        .ruser(s_axi_ruser[p]),
        .cfg(cfg),
        .grant(port_grant),
        .owns_any(port_owns_of[p]),
        .handover_ways(handover_ways),
        .init_done(init_done),
        .rd_req(port_rd_req[p]),
        .wr_req(port_wr_req[p]),
        .rrsp(port_rrsp[p]),
        .wrsp(port_wrsp[p]),
        .rsv_rd(port_rsv_rd[p]),
        .rsv_wr(port_rsv_wr[p]),
        .rsv_rsp(port_rsv_rsp[p]),
        .inflight(port_inflight[p]),
        .evt(port_evt[p]),
        .rd_bytes(rd_bytes[p]),
        .wr_bytes(wr_bytes[p])
    );
  end

  // lockstep self-test and errors
  safe_test_t safety_test;
  logic [SAFE_XBAR_GROUPS-1:0] xbar_safety;
  logic [NUM_PARTS-1:0][SAFE_PART_GROUPS-1:0] part_safety;
  logic [NUM_CHANS-1:0][NUM_PORTS-1:0] chan_rd_hold;

  glg_xbar u_xbar (
      .clk(clk),
      .rst_n(rst_n),
      .port_rd_req(port_rd_req),
      .port_wr_req(port_wr_req),
      .port_rrsp(port_rrsp),
      .port_wrsp(port_wrsp),
      .port_rsv_rd(port_rsv_rd),
      .port_rsv_wr(port_rsv_wr),
      .port_rsv_rsp(port_rsv_rsp),
      .sp_lane(xb_sp_lane),
      .dram_lane(xb_dram_lane),
      .sp_rrsp(xb_sp_rrsp),
      .sp_wrsp(xb_sp_wrsp),
      .dram_rrsp(xb_dram_rrsp),
      .dram_wrsp(xb_dram_wrsp),
      .dram_rd_hold(chan_rd_hold),
      .rsv_lane(xb_rsv_lane),
      .rsv_rsp(xb_rsv_rsp),
      .part_grant(part_grant),
      .part_owns(part_owns),
      .port_grant(port_grant),
      .port_owns(port_owns),
      .test(safety_test),
      .xbar_error(xbar_safety)
  );

  // partitions
  for (genvar k = 0; k < NUM_PARTS; k++) begin : g_part
    glg_sreq_if sp_lane[QUADS] ();
    glg_rrsp_if sp_rrsp[QUADS] ();
    glg_wrsp_if sp_wrsp[QUADS] ();
    glg_rsv_lane_if rsv_lane[QUADS] ();
    glg_rsv_rsp_if rsv_rsp[QUADS] ();
    glg_sreq_if dram_lane[SLICES] ();
    glg_rrsp_if dram_rrsp[SLICES] ();
    glg_wrsp_if dram_wrsp[SLICES] ();
    glg_dram_if phy[SLICES] ();

    // crossbar links
    for (genvar q = 0; q < QUADS; q++) begin : g_quad
      assign sp_lane[q].valid = xb_sp_lane[k*QUADS+q].valid;
      assign sp_lane[q].req = xb_sp_lane[k*QUADS+q].req;
      assign xb_sp_lane[k*QUADS+q].ready = sp_lane[q].ready;
      assign xb_sp_rrsp[k*QUADS+q].valid = sp_rrsp[q].valid;
      assign xb_sp_rrsp[k*QUADS+q].rsp = sp_rrsp[q].rsp;
      assign sp_rrsp[q].ready = xb_sp_rrsp[k*QUADS+q].ready;
      assign xb_sp_wrsp[k*QUADS+q].valid = sp_wrsp[q].valid;
      assign xb_sp_wrsp[k*QUADS+q].rsp = sp_wrsp[q].rsp;
      assign sp_wrsp[q].ready = xb_sp_wrsp[k*QUADS+q].ready;
      assign rsv_lane[q].valid = xb_rsv_lane[k*QUADS+q].valid;
      assign rsv_lane[q].req = xb_rsv_lane[k*QUADS+q].req;
      assign xb_rsv_rsp[k*QUADS+q].valid = rsv_rsp[q].valid;
      assign xb_rsv_rsp[k*QUADS+q].rsp = rsv_rsp[q].rsp;
    end

    // channel c = k * SLICES + s is slice s of partition k
    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      localparam int CHAN = k * SLICES + s;

      assign dram_lane[s].valid = xb_dram_lane[CHAN].valid;
      assign dram_lane[s].req = xb_dram_lane[CHAN].req;
      assign xb_dram_lane[CHAN].ready = dram_lane[s].ready;
      assign xb_dram_rrsp[CHAN].valid = dram_rrsp[s].valid;
      assign xb_dram_rrsp[CHAN].rsp = dram_rrsp[s].rsp;
      assign dram_rrsp[s].ready = xb_dram_rrsp[CHAN].ready;
      assign xb_dram_wrsp[CHAN].valid = dram_wrsp[s].valid;
      assign xb_dram_wrsp[CHAN].rsp = dram_wrsp[s].rsp;
      assign dram_wrsp[s].ready = xb_dram_wrsp[CHAN].ready;

      // dram channel pins
      assign dram_row_valid[CHAN] = phy[s].row_valid;
      assign dram_row_cmd[CHAN] = phy[s].row.cmd;
      assign dram_row_bank[CHAN] = phy[s].row.bank;
      assign dram_row_addr[CHAN] = phy[s].row.row;
      assign dram_col_valid[CHAN] = phy[s].col_valid;
      assign dram_col_write[CHAN] = phy[s].col.write;
      assign dram_col_ap[CHAN] = phy[s].col.auto_pre;
      assign dram_col_bank[CHAN] = phy[s].col.bank;
      assign dram_col_addr[CHAN] = phy[s].col.col;
      assign dram_wvalid[CHAN] = phy[s].wdata_valid;
      assign dram_wdata[CHAN] = phy[s].wdata;
      assign dram_wmask[CHAN] = phy[s].wmask;
      assign dram_wpoison[CHAN] = phy[s].wpoison;
      assign phy[s].rdata_valid = dram_rvalid[CHAN];
      assign phy[s].rdata = dram_rdata[CHAN];
      assign phy[s].rerr = dram_rerr[CHAN];
    end

    glg_partition #(
        .PART(k)
    ) u_partition (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg),
        .chirp_start(chirp_q),
        .frame_start(frame_q),
        .sp_lane(sp_lane),
        .dram_lane(dram_lane),
        .sp_rrsp(sp_rrsp),
        .sp_wrsp(sp_wrsp),
        .dram_rrsp(dram_rrsp),
        .dram_wrsp(dram_wrsp),
        .rsv_lane(rsv_lane),
        .rsv_rsp(rsv_rsp),
        .grant(part_grant[k]),
        .owns_any(part_owns[k]),
        .full_table(full_table[k]),
        .test(safety_test),
        .safety(part_safety[k]),
        .inflight(inflight),
        .handover_ways(part_handover_ways[k]),
        .phy(phy),
        .rd_hold(chan_rd_hold[k*SLICES+:SLICES]),
        .evt(part_evt[k]),
        .chan_evt(chan_evt[k*SLICES+:SLICES]),
        .handover_busy(handover_busy[k]),
        .handover_done(handover_done[k]),
        .init_done(part_init_done[k])
    );
  end

  glg_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .chirp_start(chirp_q),
      .frame_start(frame_q),
      .time_now(time_q),
      .cfg(cfg),
      .init_done(init_done),
      .full_table(full_table),
      .handover_busy(handover_busy),
      .handover_done(handover_done),
      .port_evt(port_evt),
      .part_evt(part_evt),
      .chan_evt(chan_evt),
      .rd_bytes(rd_bytes),
      .wr_bytes(wr_bytes),
      .irq_error(irq_error),
      .irq_deadline(irq_deadline),
      .part_safety(part_safety),
      .xbar_safety(xbar_safety),
      .safety_test(safety_test),
      .safety_alarm(safety_alarm)
  );

endmodule
