module glg_mshr_chk
  import glg_pkg::*;
  import glg_cache_pkg::*;
#(
    parameter int SLICE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [MSHRS-1:0] valid,
    input logic [MSHRS-1:0] busy,
    input logic [MSHRS-1:0][LINE_W-1:0] line,
    input logic [MSHRS-1:0][COUNT_W-1:0] count,
    input logic [MSHRS-1:0][LINE_SECTORS-1:0] issued,
    input logic open,
    input logic join_entry,
    input logic fetch,
    input logic [MSHR_W-1:0] cmd_idx,
    input logic [SEC_W-1:0] cmd_sector,
    input logic [MSHRS-1:0] match_vec,
    input logic match,
    input logic match_full,
    input logic fill_valid,
    input logic [MSHR_W-1:0] fill_entry,
    input logic [SEC_W-1:0] fill_sector,
    input logic pick,
    input logic [MSHR_W-1:0] pick_idx,
    input logic s2_fire,
    input logic s2_last,
    input logic [MSHR_W-1:0] s2_entry,
    input logic fill_out_valid,
    input logic [SET_W-1:0] fill_set
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // one entry per line, a parallel compare of every pair
  logic duplicate;
  logic over_count;

  always_comb begin
    duplicate  = 1'b0;
    over_count = 1'b0;
    for (int e = 0; e < MSHRS; e++) begin
      for (int f = e + 1; f < MSHRS; f++) begin
        if (valid[e] && valid[f] && line[e] == line[f]) begin
          duplicate = 1'b1;
        end
      end
      if (valid[e] && count[e] > COUNT_W'(TARGETS)) begin
        over_count = 1'b1;
      end
    end
  end

  one_entry_per_line :
  assert property (!duplicate);

  targets_bounded :
  assert property (!over_count);

  open_needs_free :
  assert property (open |-> !valid[cmd_idx] && !join_entry);

  join_needs_room :
  assert property (join_entry |-> valid[cmd_idx] && !busy[cmd_idx]
                   && count[cmd_idx] < COUNT_W'(TARGETS));

  fetch_only_when_missing :
  assert property (fetch && join_entry |-> !issued[cmd_idx][cmd_sector]);

  fetch_with_command :
  assert property (fetch |-> open || join_entry);

  one_match :
  assert property ($onehot0(match_vec));

  fill_expected :
  assert property (fill_valid |-> valid[fill_entry] && issued[fill_entry][fill_sector]);

  pick_complete :
  assert property (pick |-> valid[pick_idx] && !busy[pick_idx] && issued[pick_idx] == '0);

  free_busy_entry :
  assert property (s2_fire && s2_last |-> valid[s2_entry] && busy[s2_entry]);

  // a fill writes the row of its line's set in the slice's half of the partition
  fill_row_in_slice :
  assert property (fill_out_valid |-> fill_set[SET_W-1-:SLICE_W] == SLICE_W'($unsigned(
      SLICE
  )) && fill_set[SLICE_SET_W-1:0] == line[s2_entry][SLICE_SET_W-1:0]);

  file_full :
  cover property (valid == '1);

  list_full :
  cover property (match && match_full);

endmodule

bind glg_mshr glg_mshr_chk #(
    .SLICE(SLICE)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid),
    .busy(busy),
    .line(line),
    .count(count),
    .issued(issued),
    .open(open),
    .join_entry(join_entry),
    .fetch(fetch),
    .cmd_idx(cmd_idx),
    .cmd_sector(cmd_sector),
    .match_vec(match_vec),
    .match(match),
    .match_full(match_full),
    .fill_valid(fill_valid),
    .fill_entry(fill_entry),
    .fill_sector(fill_sector),
    .pick(pick),
    .pick_idx(pick_idx),
    .s2_fire(s2_fire),
    .s2_last(s2_last),
    .s2_entry(s2_entry),
    .fill_out_valid(fill_out_valid),
    .fill_set(fill_out_req.row[SET_W-1:0])
);
