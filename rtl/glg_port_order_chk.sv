module glg_port_order_chk
  import glg_pkg::*;
#(
    parameter int unsigned N = 64,
    localparam int IDX_W = $clog2(N)
) (
    input logic clk,
    input logic rst_n,
    input logic alloc,
    input logic [ID_W-1:0] alloc_id,
    input logic alloc_ready,
    input logic [IDX_W-1:0] alloc_idx,
    input logic sel_valid,
    input logic sel_ready,
    input logic [IDX_W-1:0] sel_idx,
    input logic [ID_W-1:0] sel_id,
    input logic idle
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // reference entries: in use, id and allocation order
  logic alloc_fire;
  logic sel_fire;
  logic [N-1:0] in_use;
  logic [ID_W-1:0] entry_id[N];
  logic [N-1:0] older[N];
  logic sel_has_older;

  assign alloc_fire = alloc && alloc_ready;
  assign sel_fire   = sel_valid && sel_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      if (sel_fire) begin
        in_use[sel_idx] <= 1'b0;
      end
      if (alloc_fire) begin
        in_use[alloc_idx]   <= 1'b1;
        entry_id[alloc_idx] <= alloc_id;
        for (int unsigned j = 0; j < N; j++) begin
          older[j][alloc_idx] <= in_use[j] && !(sel_fire && sel_idx == IDX_W'(j));
          older[alloc_idx][j] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    sel_has_older = 1'b0;
    for (int unsigned j = 0; j < N; j++) begin
      if (in_use[j] && older[j][sel_idx] && entry_id[j] == entry_id[sel_idx]) begin
        sel_has_older = 1'b1;
      end
    end
  end

  // nothing duplicated or lost
  a_alloc_unused :
  assert property (alloc_fire |-> !in_use[alloc_idx]);

  a_sel_in_use :
  assert property (sel_fire |-> in_use[sel_idx] && sel_id == entry_id[sel_idx]);

  a_ready_when_free :
  assert property (alloc_ready == ($unsigned($countones(in_use)) < N));

  a_idle :
  assert property (idle == (in_use == '0));

  // oldest of its id first
  a_sel_oldest :
  assert property (sel_fire |-> !sel_has_older);

  c_same_id_chain :
  cover property (alloc_fire && sel_fire && alloc_id == sel_id);

endmodule

bind glg_port_order glg_port_order_chk #(
    .N(N)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc(alloc),
    .alloc_id(alloc_id),
    .alloc_ready(alloc_ready),
    .alloc_idx(alloc_idx),
    .sel_valid(sel_valid),
    .sel_ready(sel_ready),
    .sel_idx(sel_idx),
    .sel_id(sel_id),
    .idle(idle)
);
