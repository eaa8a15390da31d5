module glg_slot_core
  import glg_pkg::*;
#(
    parameter int STATE_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic chirp_start,
    input logic frame_start,
    input logic [SLOT_IDX_W-1:0] len_m1,
    input logic [SLOT_DUR_W-1:0] dur_m1,

    // table read address, the entry read there, and the whole table for the summary
    output logic [SLOT_IDX_W-1:0] slot_index,
    input slot_entry_t entry,
    input slot_entry_t [SLOT_ENTRIES-1:0] slots,
    input logic check_invert,

    output grant_t grant,
    output logic [NUM_PORTS-1:0] owns_any,
    output grant_t local_grant,
    output logic full_table,

    output logic [STATE_W-1:0] state,
    output logic parity_flag
);

  // the table is read one cycle before the grant register shows its bank cycle
  localparam int READ_LEAD = GRANT_LEAD + 1;
  localparam logic [QUAD_W-1:0] PHASE_RESET = QUAD_W'(READ_LEAD % QUADS);
  localparam int LOCAL_DELAY = GRANT_LEAD - LOCAL_LEAD;
  localparam int GRANT_W = $bits(grant_t);
  localparam int LAYOUT_W = SLOT_IDX_W + SLOT_DUR_W + QUAD_W + 1 + (LOCAL_DELAY + 1) * GRANT_W + NUM_PORTS + 1;

  // the pulse input register in glg_mss and the index register add one cycle each
  if (READ_LEAD + 2 != SLOT_LOOKAHEAD) begin : g_anchor_check
    $error("re-anchor latency does not match SLOT_LOOKAHEAD");
  end

  if (STATE_W != LAYOUT_W) begin : g_state_check
    $error("STATE_W does not match the compared vector");
  end

  // slot index and phase of bank cycle now + READ_LEAD
  logic [SLOT_DUR_W-1:0] slot_count;
  logic [QUAD_W-1:0] phase;
  logic anchor;

  // A pulse seen here in cycle t starts entry 0 on bank cycle t + SLOT_LOOKAHEAD - 1, which
  // the index registers hold from the next cycle. A later pulse does not cancel it, because the
  // owners of that bank cycle go out to the ports before the later pulse arrives.
  assign anchor = chirp_start || frame_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_index <= '0;
      slot_count <= '0;
      phase <= PHASE_RESET;
    end else begin
      phase <= phase + 1'b1;
      if (anchor) begin
        slot_index <= '0;
        slot_count <= '0;
      end else if (slot_count >= dur_m1) begin
        slot_count <= '0;
        slot_index <= (slot_index >= len_m1) ? '0 : slot_index + 1'b1;
      end else begin
        slot_count <= slot_count + 1'b1;
      end
    end
  end

  // rotating slot v of bank cycle b is physical quadrant (v + b) mod 4
  logic [QUADS-1:0][QUADS-1:0] rotate;
  grant_t grant_next;

  always_comb begin
    grant_next = '0;
    for (int q = 0; q < QUADS; q++) begin
      for (int v = 0; v < QUADS; v++) begin
        rotate[q][v] = QUAD_W'(v) + phase == QUAD_W'(q);
        if (rotate[q][v]) begin
          grant_next.valid[q] = entry.valid[v];
          grant_next.owner[q] = entry.owner[v];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant <= '0;
    end else begin
      grant <= grant_next;
    end
  end

  // partition-local copy for the bank arbiter
  grant_t [LOCAL_DELAY-1:0] grant_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_delay <= '0;
    end else begin
      grant_delay <= {grant_delay[LOCAL_DELAY-2:0], grant};
    end
  end

  assign local_grant = grant_delay[LOCAL_DELAY-1];

  // Load the summary once, in the cycle after the frame start, when the table it applies
  // is in place. The copy sees the same table two cycles later, because frame starts are
  // at least four cycles apart.
  logic summary_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      summary_load <= 1'b0;
    end else begin
      summary_load <= frame_start;
    end
  end

  // table summary over entries 0 to L-1
  logic [NUM_PORTS-1:0] owns_next;
  logic full_next;

  always_comb begin
    owns_next = '0;
    full_next = 1'b1;
    for (int e = 0; e < SLOT_ENTRIES; e++) begin
      if (SLOT_IDX_W'(e) <= len_m1) begin
        full_next = full_next && (&slots[e].valid);
        for (int v = 0; v < QUADS; v++) begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (slots[e].valid[v] && slots[e].owner[v] == PORT_W'(p)) begin
              owns_next[p] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owns_any   <= '0;
      full_table <= 1'b0;
    end else if (summary_load) begin
      owns_any   <= owns_next;
      full_table <= full_next;
    end
  end

  // check bits
  logic read_fail;
  logic table_fail;

  assign read_fail = !slot_entry_ok(entry, slot_index) ^ check_invert;

  always_comb begin
    table_fail = 1'b0;
    for (int e = 0; e < SLOT_ENTRIES; e++) begin
      table_fail = table_fail || !slot_entry_ok(slots[e], SLOT_IDX_W'(e));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_flag <= 1'b0;
    end else begin
      parity_flag <= read_fail || (summary_load && table_fail);
    end
  end

  // compared vector, lowest field first
  assign state = {
    full_table, owns_any, grant_delay, grant, summary_load, phase, slot_count, slot_index
  };

endmodule
