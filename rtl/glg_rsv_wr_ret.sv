module glg_rsv_wr_ret
  import glg_pkg::*;
  import glg_rsv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // last beat of a burst taken by the booking stage
    input logic take_last,
    input logic [ID_W-1:0] take_id,
    input logic [1:0] take_resp,
    input logic [SADDR_W-1:0] take_saddr,
    output logic room,

    // write response channel
    output logic bvalid,
    input logic bready,
    output logic [ID_W-1:0] bid,
    output logic [1:0] bresp,

    output logic late,
    output logic [SADDR_W-1:0] late_saddr,
    output logic busy
);

  localparam int CNT_W = $clog2(B_DEPTH + 1);

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [1:0] resp;
    logic [SADDR_W-1:0] saddr;
  } bresp_t;

  bresp_t push_data;
  bresp_t head;
  logic full;
  logic empty;
  logic [CNT_W-1:0] count;
  logic [B_DUE-1:0] due_line;
  logic [CNT_W-1:0] pend;
  logic due_now;
  logic load;

  assign push_data = '{id: take_id, resp: take_resp, saddr: take_saddr};

  glg_fifo #(
      .WIDTH($bits(bresp_t)),
      .DEPTH(B_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(take_last),
      .push_data(push_data),
      .full(full),
      .pop(load),
      .pop_data(head),
      .empty(empty),
      .count(count)
  );

  assign room = !full;

  // each response becomes due a fixed time after its last beat
  assign due_now = due_line[B_DUE-1];
  assign load = (due_now || pend != '0) && (!bvalid || bready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_line <= '0;
      pend <= '0;
      bvalid <= 1'b0;
    end else begin
      due_line <= {due_line[B_DUE-2:0], take_last};
      pend <= pend + CNT_W'(due_now) - CNT_W'(load);
      if (load) begin
        bvalid <= 1'b1;
      end else if (bready) begin
        bvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      bid   <= head.id;
      bresp <= head.resp;
    end
  end

  assign late = pend != '0;
  assign late_saddr = head.saddr;
  assign busy = !empty || bvalid;

  /* verilator lint_off UNUSEDSIGNAL */
  // the count is kept for the checker
  logic unused_count;
  assign unused_count = ^count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
