module glg_xbar_req
  import glg_pkg::*;
#(
    parameter  int STREAMS = 2 * NUM_PORTS,
    parameter  int LANES   = PART_LANES * NUM_PARTS,
    parameter  int WIDTH   = $bits(sreq_t),
    localparam int LANE_W  = $clog2(LANES)
) (
    input logic clk,
    input logic rst_n,

    // request streams with their target lane
    input logic [STREAMS-1:0] in_valid,
    output logic [STREAMS-1:0] in_ready,
    input logic [STREAMS-1:0][LANE_W-1:0] in_lane,
    input logic [STREAMS-1:0][WIDTH-1:0] in_data,

    // lanes
    output logic [LANES-1:0] out_valid,
    input logic [LANES-1:0] out_ready,
    output logic [LANES-1:0][WIDTH-1:0] out_data
);

  localparam int BUF_DEPTH = 2;
  localparam int BUF_COUNT_W = $clog2(BUF_DEPTH + 1);

  // two-entry input buffers keep the stream ready a register
  logic [STREAMS-1:0] head_valid;
  logic [STREAMS-1:0][LANE_W-1:0] head_lane;
  logic [STREAMS-1:0][WIDTH-1:0] head_data;
  logic [STREAMS-1:0] head_pop;

  for (genvar s = 0; s < STREAMS; s++) begin : g_in
    logic full;
    logic empty;
    logic [BUF_COUNT_W-1:0] count;

    glg_fifo #(
        .WIDTH(LANE_W + WIDTH),
        .DEPTH(BUF_DEPTH)
    ) u_buf (
        .clk(clk),
        .rst_n(rst_n),
        .push(in_valid[s]),
        .push_data({in_lane[s], in_data[s]}),
        .full(full),
        .pop(head_pop[s]),
        .pop_data({head_lane[s], head_data[s]}),
        .empty(empty),
        .count(count)
    );

    assign in_ready[s]   = !full;
    assign head_valid[s] = !empty;

    logic unused_count;
    assign unused_count = ^count;
  end

  // one winner per lane, head of line per stream
  logic [LANES-1:0][STREAMS-1:0] lane_req;
  logic [LANES-1:0][STREAMS-1:0] lane_gnt;
  logic [LANES-1:0] lane_load;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar s = 0; s < STREAMS; s++) begin : g_req
      assign lane_req[l][s] = head_valid[s] && (head_lane[s] == LANE_W'(l));
    end

    assign lane_load[l] = !out_valid[l] || out_ready[l];

    glg_rr_arb #(
        .N(STREAMS)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(lane_req[l]),
        .gnt(lane_gnt[l]),
        .advance(lane_load[l])
    );

    logic [WIDTH-1:0] winner;

    always_comb begin
      winner = '0;
      for (int s = 0; s < STREAMS; s++) begin
        winner |= lane_gnt[l][s] ? head_data[s] : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[l] <= 1'b0;
      end else if (lane_load[l]) begin
        out_valid[l] <= lane_req[l] != '0;
      end
    end

    always_ff @(posedge clk) begin
      if (lane_load[l]) begin
        out_data[l] <= winner;
      end
    end
  end

  always_comb begin
    head_pop = '0;
    for (int l = 0; l < LANES; l++) begin
      head_pop |= lane_load[l] ? lane_gnt[l] : '0;
    end
  end

endmodule
