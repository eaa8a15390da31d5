module glg_xbar_req_part
  import glg_pkg::*;
#(
    parameter  int PORTS   = NUM_PORTS,
    parameter  int LANES   = PART_LANES,
    parameter  int HEAD_W  = $bits(sreq_t) - STRB_W - DATA_W,
    parameter  int BODY_W  = STRB_W + DATA_W,
    parameter  int CMP_BASE = 0,
    localparam int STREAMS = 2 * PORTS,
    localparam int LANE_W  = $clog2(LANES)
) (
    input logic clk,
    input logic rst_n,

    // stream heads bound for this partition, read stream of port p at 2p
    // and write stream at 2p + 1
    input logic [STREAMS-1:0] head_valid,
    input logic [STREAMS-1:0][LANE_W-1:0] head_lane,
    input logic [STREAMS-1:0][HEAD_W-1:0] head_head,
    input logic [PORTS-1:0][BODY_W-1:0] head_body,
    output logic [STREAMS-1:0] head_pop,

    // read streams held for their share of each slice's read queue
    input logic [SLICES-1:0][PORTS-1:0] rd_hold,

    // lanes of this partition, with a zero body for a read
    output logic [LANES-1:0] out_valid,
    input logic [LANES-1:0] out_ready,
    output logic [LANES-1:0][HEAD_W-1:0] out_head,
    output logic [LANES-1:0][BODY_W-1:0] out_body,

    // lockstep arbiter copies
    input logic inject,
    input logic [SAFE_INDEX_W-1:0] inject_index,
    output logic mismatch
);

  // one winner per lane, head of line per stream
  logic [LANES-1:0][STREAMS-1:0] lane_req;
  logic [LANES-1:0][STREAMS-1:0] lane_gnt;
  logic [LANES-1:0] lane_load;
  logic [LANES-1:0] lane_mismatch;

  // the dram lanes of the slices follow the quadrant lanes
  logic [LANES-1:0][PORTS-1:0] lane_hold;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    if (l < QUADS) begin : g_quad
      assign lane_hold[l] = '0;
    end else begin : g_slice
      assign lane_hold[l] = rd_hold[l-QUADS];
    end

    for (genvar s = 0; s < STREAMS; s++) begin : g_req
      assign lane_req[l][s] = head_valid[s] && (head_lane[s] == LANE_W'(l))
          && !(s % 2 == 0 && lane_hold[l][s/2]);
    end

    assign lane_load[l] = !out_valid[l] || out_ready[l];

    glg_rr_arb_lockstep #(
        .N(STREAMS),
        .BASE(CMP_BASE + 2 * STREAMS * l)
    ) u_lock (
        .clk(clk),
        .rst_n(rst_n),
        .req(lane_req[l]),
        .gnt(lane_gnt[l]),
        .advance(lane_load[l]),
        .inject(inject),
        .inject_index(inject_index),
        .mismatch(lane_mismatch[l])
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

  assign mismatch = |lane_mismatch;

  always_comb begin
    head_pop = '0;
    for (int l = 0; l < LANES; l++) begin
      head_pop |= lane_load[l] ? lane_gnt[l] : '0;
    end
  end

endmodule
