module glg_xbar_req
  import glg_pkg::*;
#(
    parameter  int PORTS  = NUM_PORTS,
    parameter  int LANES  = PART_LANES * NUM_PARTS,
    parameter  int HEAD_W = 1,
    parameter  int BODY_W = 1,
    localparam int LANE_W = $clog2(LANES)
) (
    input logic clk,
    input logic rst_n,

    // read streams, header only
    input logic [PORTS-1:0] rd_valid,
    output logic [PORTS-1:0] rd_ready,
    input logic [PORTS-1:0][LANE_W-1:0] rd_lane,
    input logic [PORTS-1:0][HEAD_W-1:0] rd_head,

    // write and atomic streams, header and body
    input logic [PORTS-1:0] wr_valid,
    output logic [PORTS-1:0] wr_ready,
    input logic [PORTS-1:0][LANE_W-1:0] wr_lane,
    input logic [PORTS-1:0][HEAD_W-1:0] wr_head,
    input logic [PORTS-1:0][BODY_W-1:0] wr_body,

    // lanes, with a zero body for a read
    output logic [LANES-1:0] out_valid,
    input logic [LANES-1:0] out_ready,
    output logic [LANES-1:0][HEAD_W-1:0] out_head,
    output logic [LANES-1:0][BODY_W-1:0] out_body
);

  localparam int STREAMS = 2 * PORTS;
  localparam int BUF_DEPTH = 2;
  localparam int BUF_COUNT_W = $clog2(BUF_DEPTH + 1);

  // two-entry input buffers keep the stream ready a register; read stream of
  // port p at 2p, write stream at 2p + 1
  logic [STREAMS-1:0] head_valid;
  logic [STREAMS-1:0][LANE_W-1:0] head_lane;
  logic [STREAMS-1:0][HEAD_W-1:0] head_head;
  logic [PORTS-1:0][BODY_W-1:0] head_body;
  logic [STREAMS-1:0] head_pop;

  for (genvar p = 0; p < PORTS; p++) begin : g_in
    logic rd_full;
    logic rd_empty;
    logic [BUF_COUNT_W-1:0] rd_count;
    logic wr_full;
    logic wr_empty;
    logic [BUF_COUNT_W-1:0] wr_count;

    glg_fifo #(
        .WIDTH(LANE_W + HEAD_W),
        .DEPTH(BUF_DEPTH)
    ) u_rd_buf (
        .clk(clk),
        .rst_n(rst_n),
        .push(rd_valid[p]),
        .push_data({rd_lane[p], rd_head[p]}),
        .full(rd_full),
        .pop(head_pop[2*p]),
        .pop_data({head_lane[2*p], head_head[2*p]}),
        .empty(rd_empty),
        .count(rd_count)
    );

    glg_fifo #(
        .WIDTH(LANE_W + HEAD_W + BODY_W),
        .DEPTH(BUF_DEPTH)
    ) u_wr_buf (
        .clk(clk),
        .rst_n(rst_n),
        .push(wr_valid[p]),
        .push_data({wr_lane[p], wr_head[p], wr_body[p]}),
        .full(wr_full),
        .pop(head_pop[2*p+1]),
        .pop_data({head_lane[2*p+1], head_head[2*p+1], head_body[p]}),
        .empty(wr_empty),
        .count(wr_count)
    );

    assign rd_ready[p] = !rd_full;
    assign wr_ready[p] = !wr_full;
    assign head_valid[2*p] = !rd_empty;
    assign head_valid[2*p+1] = !wr_empty;

    logic unused_count;
    assign unused_count = ^{rd_count, wr_count};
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

    // only write streams drive the body select
    logic [HEAD_W-1:0] winner_head;
    logic [BODY_W-1:0] winner_body;

    always_comb begin
      winner_head = '0;
      winner_body = '0;
      for (int s = 0; s < STREAMS; s++) begin
        winner_head |= lane_gnt[l][s] ? head_head[s] : '0;
      end
      for (int p = 0; p < PORTS; p++) begin
        winner_body |= lane_gnt[l][2*p+1] ? head_body[p] : '0;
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
        out_head[l] <= winner_head;
        out_body[l] <= winner_body;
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
