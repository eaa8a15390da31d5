module glg_xbar_req
  import glg_pkg::*;
#(
    parameter  int PORTS  = NUM_PORTS,
    parameter  int PARTS  = NUM_PARTS,
    parameter  int HEAD_W = $bits(sreq_t) - STRB_W - DATA_W,
    parameter  int BODY_W = STRB_W + DATA_W,
    localparam int LANE_W = $clog2(PART_LANES)
) (
    input logic clk,
    input logic rst_n,

    // read streams, header only
    input logic [PORTS-1:0] rd_valid,
    output logic [PORTS-1:0] rd_ready,
    input logic [PORTS-1:0][PART_W-1:0] rd_part,
    input logic [PORTS-1:0][LANE_W-1:0] rd_lane,
    input logic [PORTS-1:0][HEAD_W-1:0] rd_head,

    // write and atomic streams, header and body
    input logic [PORTS-1:0] wr_valid,
    output logic [PORTS-1:0] wr_ready,
    input logic [PORTS-1:0][PART_W-1:0] wr_part,
    input logic [PORTS-1:0][LANE_W-1:0] wr_lane,
    input logic [PORTS-1:0][HEAD_W-1:0] wr_head,
    input logic [PORTS-1:0][BODY_W-1:0] wr_body,

    // lanes of each partition, with a zero body for a read
    output logic [PARTS-1:0][PART_LANES-1:0] out_valid,
    input logic [PARTS-1:0][PART_LANES-1:0] out_ready,
    output logic [PARTS-1:0][PART_LANES-1:0][HEAD_W-1:0] out_head,
    output logic [PARTS-1:0][PART_LANES-1:0][BODY_W-1:0] out_body,

    // read streams held for their share of each channel's read queue
    input logic [PARTS-1:0][SLICES-1:0][PORTS-1:0] rd_hold,

    // lockstep arbiter copies
    input logic inject,
    input logic [SAFE_INDEX_W-1:0] inject_index,
    output logic mismatch
);

  localparam int STREAMS = 2 * PORTS;

  // Two-entry skid buffers keep the stream ready a register and hold each stream head,
  // with its partition as a one-hot valid, in flops, so that the lane arbiters start
  // from registers. The read stream of port p is at 2p and its write stream at 2p + 1.
  logic [STREAMS-1:0] head_valid;
  logic [STREAMS-1:0][PARTS-1:0] head_part_valid;
  logic [STREAMS-1:0][LANE_W-1:0] head_lane;
  logic [STREAMS-1:0][HEAD_W-1:0] head_head;
  logic [PORTS-1:0][BODY_W-1:0] head_body;
  logic [STREAMS-1:0] head_pop;

  // the one-hot partition is zero without a request and reset, so that it reads zero
  // whenever its buffer is empty
  function automatic logic [PARTS-1:0] part_onehot(logic valid, logic [PART_W-1:0] part);
    return valid ? PARTS'(1) << part : '0;
  endfunction

  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar p = 0; p < PORTS; p++) begin : g_in
    glg_port_skid #(
        .WIDTH(PARTS + LANE_W + HEAD_W),
        .RESET_BITS(PARTS)
    ) u_rd_buf (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(rd_valid[p]),
        .in_ready(rd_ready[p]),
        .in_data({part_onehot(rd_valid[p], rd_part[p]), rd_lane[p], rd_head[p]}),
        .out_valid(head_valid[2*p]),
        .out_ready(head_pop[2*p]),
        .out_data({head_part_valid[2*p], head_lane[2*p], head_head[2*p]}),
        .held_valid(),
        .held_data()
    );

    glg_port_skid #(
        .WIDTH(PARTS + LANE_W + HEAD_W + BODY_W),
        .RESET_BITS(PARTS)
    ) u_wr_buf (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(wr_valid[p]),
        .in_ready(wr_ready[p]),
        .in_data({part_onehot(wr_valid[p], wr_part[p]), wr_lane[p], wr_head[p], wr_body[p]}),
        .out_valid(head_valid[2*p+1]),
        .out_ready(head_pop[2*p+1]),
        .out_data({head_part_valid[2*p+1], head_lane[2*p+1], head_head[2*p+1], head_body[p]}),
        .held_valid(),
        .held_data()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // one request network per partition, and a stream head bound for one partition is
  // popped by one network at most
  logic [PARTS-1:0][STREAMS-1:0] part_pop;
  logic [PARTS-1:0] part_mismatch;

  for (genvar k = 0; k < PARTS; k++) begin : g_part
    logic [STREAMS-1:0] part_valid;

    for (genvar s = 0; s < STREAMS; s++) begin : g_stream
      assign part_valid[s] = head_part_valid[s][k];
    end

    glg_xbar_req_part #(
        .PORTS(PORTS),
        .LANES(PART_LANES),
        .HEAD_W(HEAD_W),
        .BODY_W(BODY_W),
        .CMP_BASE(2 * STREAMS * PART_LANES * k)
    ) u_part (
        .clk(clk),
        .rst_n(rst_n),
        .head_valid(part_valid),
        .head_lane(head_lane),
        .head_head(head_head),
        .head_body(head_body),
        .head_pop(part_pop[k]),
        .rd_hold(rd_hold[k]),
        .out_valid(out_valid[k]),
        .out_ready(out_ready[k]),
        .out_head(out_head[k]),
        .out_body(out_body[k]),
        .inject(inject),
        .inject_index(inject_index),
        .mismatch(part_mismatch[k])
    );
  end

  assign mismatch = |part_mismatch;

  always_comb begin
    head_pop = '0;
    for (int k = 0; k < PARTS; k++) begin
      head_pop |= part_pop[k];
    end
  end

endmodule
