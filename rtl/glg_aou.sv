module glg_aou
  import glg_pkg::*;
(
    input logic clk,

    // merge-step lanes, one per quadrant
    input logic [QUADS-1:0] load,
    input amo_op_e [QUADS-1:0] op,
    input logic [QUADS-1:0] dword,
    input logic [QUADS-1:0][SECTOR_LOG2-1:0] offset,
    input logic [QUADS-1:0][DATA_W-1:0] wdata,
    input logic [QUADS-1:0][DATA_W-1:0] old_sector,
    output logic [QUADS-1:0][DATA_W-1:0] new_sector,
    output logic [QUADS-1:0][BUSER_W-1:0] old_value,
    output logic [QUADS-1:0] malformed
);

  for (genvar q = 0; q < QUADS; q++) begin : g_lane
    logic [DATA_W-1:0] lane_new;
    logic [BUSER_W-1:0] lane_old;
    logic lane_malformed;

    glg_amo_alu u_alu (
        .op(op[q]),
        .dword(dword[q]),
        .offset(offset[q]),
        .wdata(wdata[q]),
        .old_sector(old_sector[q]),
        .new_sector(lane_new),
        .old_value(lane_old),
        .malformed(lane_malformed)
    );

    always_ff @(posedge clk) begin
      if (load[q]) begin
        new_sector[q] <= lane_new;
        old_value[q]  <= lane_old;
        malformed[q]  <= lane_malformed;
      end
    end
  end

endmodule
