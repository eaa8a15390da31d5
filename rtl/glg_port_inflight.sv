module glg_port_inflight
  import glg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // address handshakes, bound to the frame parity of their cycle
    input logic parity,
    input logic ar_bind,
    input logic [AXI_LEN_W-1:0] ar_len,
    input logic aw_bind,
    input logic [AXI_LEN_W-1:0] aw_len,

    // best-effort sectors done: local errors and responses from the partitions
    input logic [BE_DONE_N-1:0] be_done,
    input logic [BE_DONE_N-1:0] be_done_parity,

    // reserved sectors taken, booked or refused
    input logic rsv_rd_take,
    input logic rsv_rd_parity,
    input logic rsv_wr_take,
    input logic rsv_wr_parity,

    output logic [1:0] busy
);

  localparam int DONE_N = BE_DONE_N + 2;
  localparam int DONE_W = $clog2(DONE_N + 1);

  typedef struct packed {
    logic rd;
    logic rd_parity;
    logic wr;
    logic wr_parity;
  } rsv_stage_t;

  // A reserved sector meets the bank within 11 cycles of being taken. It stays counted
  // for the whole read latency, which leaves margin behind the bank pipe.
  localparam int RSV_HOLD = RSV_RD_LAT;

  rsv_stage_t [RSV_HOLD-1:0] rsv_pipe;
  rsv_stage_t rsv_taken;
  logic [DONE_N-1:0] done;
  logic [DONE_N-1:0] done_parity;
  logic [1:0][INFLIGHT_W-1:0] count;
  logic [1:0][INFLIGHT_W-1:0] count_next;
  logic [1:0][DONE_W-1:0] done_count;
  logic [1:0][INFLIGHT_W-1:0] ar_add;
  logic [1:0][INFLIGHT_W-1:0] aw_add;

  // reserved hold line
  always_comb begin
    rsv_taken.rd = rsv_rd_take;
    rsv_taken.rd_parity = rsv_rd_take && rsv_rd_parity;
    rsv_taken.wr = rsv_wr_take;
    rsv_taken.wr_parity = rsv_wr_take && rsv_wr_parity;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv_pipe <= '0;
    end else begin
      rsv_pipe[0] <= rsv_taken;
      for (int i = 1; i < RSV_HOLD; i++) begin
        rsv_pipe[i] <= rsv_pipe[i-1];
      end
    end
  end

  assign done = {be_done, rsv_pipe[RSV_HOLD-1].rd, rsv_pipe[RSV_HOLD-1].wr};
  assign done_parity = {
    be_done_parity, rsv_pipe[RSV_HOLD-1].rd_parity, rsv_pipe[RSV_HOLD-1].wr_parity
  };

  // per-parity counts
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      done_count[e] = '0;
      for (int i = 0; i < DONE_N; i++) begin
        done_count[e] += DONE_W'(done[i] && done_parity[i] == 1'($unsigned(e)));
      end
      ar_add[e] = (ar_bind && parity == 1'($unsigned(e))) ? INFLIGHT_W'(ar_len) + 1'b1 : '0;
      aw_add[e] = (aw_bind && parity == 1'($unsigned(e))) ? INFLIGHT_W'(aw_len) + 1'b1 : '0;
      count_next[e] = count[e] + ar_add[e] + aw_add[e] - INFLIGHT_W'(done_count[e]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count_next;
    end
  end

  assign busy[0] = count[0] != '0;
  assign busy[1] = count[1] != '0;

endmodule
