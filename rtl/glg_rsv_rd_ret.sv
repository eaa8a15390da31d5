module glg_rsv_rd_ret
  import glg_pkg::*;
  import glg_rsv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // beat taken by the booking stage
    input logic take,
    input logic take_bank,
    input logic [1:0] take_resp,
    input logic [ID_W-1:0] take_id,
    input logic take_last,
    input logic [SADDR_W-1:0] take_saddr,
    output logic [SLOT_W-1:0] alloc_slot,
    output logic room,

    // release and return of the bank read
    input logic rel_valid,
    input logic [SLOT_W-1:0] rel_slot,
    input logic rsp_valid,
    input logic rsp_poison,
    input logic [DATA_W-1:0] rsp_data,

    // read data channel
    output logic rvalid,
    input logic rready,
    output logic [ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,
    output logic [RUSER_W-1:0] ruser,

    output logic late,
    output logic [SADDR_W-1:0] late_saddr,
    output logic poison_evt,
    output logic [SADDR_W-1:0] poison_saddr,
    output logic busy,
    output logic ret_expect,
    output logic load_fault
);

  localparam int CNT_W = SLOT_W + 1;

  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
  } ret_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic last;
    logic [SADDR_W-1:0] saddr;
  } meta_t;

  logic [CNT_W-1:0] alloc_seq;
  logic [CNT_W-1:0] load_seq;
  logic [CNT_W-1:0] free_seq;
  logic [CNT_W-1:0] pend;
  logic [R_DUE-1:0] due_line;
  ret_t ret_line[RET_LAG];
  logic [RET_SLOTS-1:0] filled;
  meta_t meta[RET_SLOTS];
  logic [1:0] resp_mem[RET_SLOTS];
  logic poison_mem[RET_SLOTS];
  logic [RET_SLOTS-1:0] no_data;
  logic due_now;
  logic load;
  logic [SLOT_W-1:0] load_slot;
  logic [CNT_W-1:0] pend_next;
  logic bypass;
  logic arrive;
  logic [SLOT_W-1:0] arrive_slot;

  assign alloc_slot = alloc_seq[SLOT_W-1:0];
  assign room = (alloc_seq - free_seq) < CNT_W'($unsigned(RET_SLOTS));
  assign load_slot = load_seq[SLOT_W-1:0];

  // each beat becomes due a fixed time after its booking
  assign due_now = due_line[R_DUE-1];
  assign load = (due_now || pend != '0) && (!rvalid || rready);

  // bank data comes back a fixed time after release
  assign arrive = ret_line[RET_LAG-1].valid;
  assign arrive_slot = ret_line[RET_LAG-1].slot;
  assign ret_expect = arrive;
  assign bypass = arrive && arrive_slot == load_slot;
  assign load_fault = load && !filled[load_slot] && !bypass;
  assign pend_next = pend + CNT_W'(due_now) - CNT_W'(load);

  // beat data, read a cycle ahead of its load
  logic data_rd_en;
  logic [SLOT_W-1:0] data_rd_slot;
  logic [DATA_W-1:0] data_rd_word;
  logic fwd_hit;
  logic [DATA_W-1:0] fwd_word;
  logic [DATA_W-1:0] load_word;

  assign data_rd_en   = due_line[R_DUE-2] || pend_next != '0;
  assign data_rd_slot = load ? load_slot + 1'b1 : load_slot;

  glg_sram_1r1w #(
      .DEPTH(RET_SLOTS),
      .WIDTH(DATA_W)
  ) u_data (
      .clk(clk),
      .wr_en(arrive),
      .wr_addr(arrive_slot),
      .wr_data(rsp_data),
      .rd_en(data_rd_en),
      .rd_addr(data_rd_slot),
      .rd_data(data_rd_word)
  );

  // the ram returns the old word when its slot is written in the read cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_hit <= 1'b0;
    end else begin
      fwd_hit <= data_rd_en && arrive && arrive_slot == data_rd_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive) begin
      fwd_word <= rsp_data;
    end
  end

  // beats that never went to a bank return zero data
  assign load_word = no_data[load_slot] ? '0 : fwd_hit ? fwd_word : data_rd_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_seq <= '0;
      load_seq <= '0;
      free_seq <= '0;
      pend <= '0;
      due_line <= '0;
      filled <= '0;
      rvalid <= 1'b0;
      for (int i = 0; i < RET_LAG; i++) begin
        ret_line[i].valid <= 1'b0;
      end
    end else begin
      if (take) begin
        alloc_seq <= alloc_seq + 1'b1;
      end
      if (load) begin
        load_seq <= load_seq + 1'b1;
      end
      if (rvalid && rready) begin
        free_seq <= free_seq + 1'b1;
      end
      pend <= pend_next;
      due_line <= {due_line[R_DUE-2:0], take};

      ret_line[0].valid <= rel_valid;
      for (int i = 1; i < RET_LAG; i++) begin
        ret_line[i].valid <= ret_line[i-1].valid;
      end

      for (int s = 0; s < RET_SLOTS; s++) begin
        if (take && !take_bank && alloc_slot == SLOT_W'($unsigned(s))) begin
          filled[s] <= 1'b1;
        end else if (arrive && arrive_slot == SLOT_W'($unsigned(s))) begin
          filled[s] <= 1'b1;
        end else if (load && load_slot == SLOT_W'($unsigned(s))) begin
          filled[s] <= 1'b0;
        end
      end

      if (load) begin
        rvalid <= 1'b1;
      end else if (rready) begin
        rvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    ret_line[0].slot <= rel_slot;
    for (int i = 1; i < RET_LAG; i++) begin
      ret_line[i].slot <= ret_line[i-1].slot;
    end

    if (take) begin
      meta[alloc_slot] <= '{id: take_id, last: take_last, saddr: take_saddr};
      resp_mem[alloc_slot] <= take_resp;
      poison_mem[alloc_slot] <= 1'b0;
      no_data[alloc_slot] <= !take_bank;
    end
    if (arrive) begin
      resp_mem[arrive_slot]   <= rsp_poison ? RESP_SLVERR : RESP_OKAY;
      poison_mem[arrive_slot] <= rsp_poison;
    end

    if (load) begin
      rid   <= meta[load_slot].id;
      rlast <= meta[load_slot].last;
      if (bypass) begin
        rdata <= rsp_data;
        rresp <= rsp_poison ? RESP_SLVERR : RESP_OKAY;
        ruser <= '0;
        ruser[0] <= rsp_poison;
      end else begin
        rdata <= load_word;
        rresp <= resp_mem[load_slot];
        ruser <= '0;
        ruser[0] <= poison_mem[load_slot];
      end
    end
  end

  // bank data returned poisoned, reported with its sector address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison_evt <= 1'b0;
    end else begin
      poison_evt <= arrive && rsp_poison;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive) begin
      poison_saddr <= meta[arrive_slot].saddr;
    end
  end

  // a due beat that is not on the bus yet
  assign late = pend != '0;
  assign late_saddr = meta[load_slot].saddr;
  assign busy = alloc_seq != free_seq;

  /* verilator lint_off UNUSEDSIGNAL */
  // the return carries no tag, its slot comes from the release line
  logic unused_rsp;
  assign unused_rsp = rsp_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
