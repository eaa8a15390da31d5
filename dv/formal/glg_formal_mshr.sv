module glg_formal_mshr
  import glg_pkg::*;
  import glg_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // per slice: lookups entering the compare stage, and the pipeline's choices
    input logic [SLICES-1:0] r_valid,
    input logic [SLICES-1:0] r_walk,
    input logic [SLICES-1:0][LINE_W-1:0] r_line,
    input logic [SLICES-1:0][SEC_W-1:0] r_sector,
    input logic [SLICES-1:0] advance,
    input logic [SLICES-1:0] want_open,
    input logic [SLICES-1:0] want_join,
    input logic [SLICES-1:0] can_alloc,
    input logic [SLICES-1:0] open_way,
    input logic [SLICES-1:0][WAY_W-1:0] open_way_idx,
    input target_t [SLICES-1:0] target,

    // per slice: fetched sectors and downstream room
    input logic [SLICES-1:0] fill_valid,
    input logic [SLICES-1:0][MSHR_W-1:0] fill_entry,
    input logic [SLICES-1:0][SEC_W-1:0] fill_sector,
    input fill_sector_t [SLICES-1:0] fill_data,
    input logic [SLICES-1:0] rd_ok,
    input logic [SLICES-1:0] wr_ok,
    input logic [SLICES-1:0] drain_ready,
    input logic [SLICES-1:0] fill_out_ready
);

  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checking <= 1'b1;
    end
  end

  // each slice has a file of its own behind its own tag pipeline
  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    // compare stage, loaded whenever it moves, as the tag pipeline does
    logic move;
    logic c_valid;
    logic c_walk;
    logic [LINE_W-1:0] c_line;
    logic [SEC_W-1:0] c_sector;

    assign move = !(c_valid && !advance[s]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        c_valid <= 1'b0;
      end else if (move) begin
        c_valid <= r_valid[s];
      end
    end

    always_ff @(posedge clk) begin
      if (move) begin
        c_walk   <= r_walk[s];
        c_line   <= r_line[s];
        c_sector <= r_sector[s];
      end
    end

    logic match;
    logic [MSHR_W-1:0] match_idx;
    logic match_busy;
    logic match_full;
    logic match_need_fetch;
    logic match_has_way;
    logic [LINE_SECTORS-1:0] match_fetch;
    logic [WAYS-1:0] way_owned;
    logic free_avail;
    logic [MSHR_W-1:0] free_idx;
    logic [LINE_W-1:0] fill_line;
    logic rd_push;
    rrsp_t rd_rsp;
    logic wr_push;
    wrsp_t wr_rsp;
    logic drain_valid;
    dreq_t drain_req;
    logic fill_out_valid;
    sreq_t fill_out_req;

    // decision: open only on a miss, join only an entry with room
    logic act;
    logic do_open;
    logic do_join;
    logic w_open;
    logic w_join;
    logic w_fetch;
    logic [MSHR_W-1:0] w_entry;
    logic [LINE_W-1:0] w_line;
    logic [SEC_W-1:0] w_sector;
    logic w_open_way;
    logic [WAY_W-1:0] w_way;
    target_t w_target;

    assign act = c_valid && !c_walk && advance[s];
    assign do_open = act && want_open[s] && !match && free_avail;
    assign do_join = act && want_join[s] && !want_open[s] && match && !match_busy && !match_full;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        w_open  <= 1'b0;
        w_join  <= 1'b0;
        w_fetch <= 1'b0;
      end else begin
        w_open  <= do_open;
        w_join  <= do_join;
        w_fetch <= do_open || (do_join && match_need_fetch);
      end
    end

    always_ff @(posedge clk) begin
      if (advance[s]) begin
        w_entry <= do_open ? free_idx : match_idx;
        w_line <= c_line;
        w_sector <= c_sector;
        w_open_way <= open_way[s];
        w_way <= open_way_idx[s];
        w_target <= target[s];
      end
    end

    glg_mshr #(
        .SLICE(s)
    ) u_mshr (
        .clk(clk),
        .rst_n(rst_n),
        .r_line(r_line[s]),
        .move(move),
        .c_valid(c_valid),
        .c_walk(c_walk),
        .c_can_alloc(can_alloc[s]),
        .c_line(c_line),
        .c_sector(c_sector),
        .match(match),
        .match_idx(match_idx),
        .match_busy(match_busy),
        .match_full(match_full),
        .match_need_fetch(match_need_fetch),
        .match_has_way(match_has_way),
        .match_fetch(match_fetch),
        .way_owned(way_owned),
        .free_avail(free_avail),
        .free_idx(free_idx),
        .open(w_open),
        .join_entry(w_join),
        .fetch(w_fetch),
        .cmd_idx(w_entry),
        .cmd_line(w_line),
        .cmd_sector(w_sector),
        .open_way(w_open_way),
        .open_way_idx(w_way),
        .target(w_target),
        .fill_valid(fill_valid[s]),
        .fill_entry(fill_entry[s]),
        .fill_sector(fill_sector[s]),
        .fill_data(fill_data[s]),
        .fill_line(fill_line),
        .rd_push(rd_push),
        .rd_rsp(rd_rsp),
        .rd_ok(rd_ok[s]),
        .wr_push(wr_push),
        .wr_rsp(wr_rsp),
        .wr_ok(wr_ok[s]),
        .drain_valid(drain_valid),
        .drain_req(drain_req),
        .drain_ready(drain_ready[s]),
        .fill_out_valid(fill_out_valid),
        .fill_out_req(fill_out_req),
        .fill_out_ready(fill_out_ready[s])
    );

    // fills come only for sectors an entry has fetched
    always_comb begin
      if (checking && rst_n) begin
        assume (!fill_valid[s] || (u_mshr.valid[fill_entry[s]] && u_mshr.issued[fill_entry[s]][fill_sector[s]]));
      end
    end

    // reference match: entries that hold the line, with the one the write stage opens now
    logic [MSHRS-1:0] holds;

    always_comb begin
      for (int e = 0; e < MSHRS; e++) begin
        holds[e] = (u_mshr.valid[e] && u_mshr.line[e] == c_line)
                || (w_open && w_entry == MSHR_W'(e) && w_line == c_line);
      end
    end

    // proved
    always_comb begin
      if (checking && rst_n) begin
        for (int e = 0; e < MSHRS; e++) begin
          for (int f = e + 1; f < MSHRS; f++) begin
            assert (!(u_mshr.valid[e] && u_mshr.valid[f] && u_mshr.line[e] == u_mshr.line[f]));
          end
        end
        if (c_valid && !c_walk) begin
          assert (match == (holds != '0));
          assert (!match || holds[match_idx]);
        end
      end
    end

    // induction invariants: the registered match, cleared while a walk step waits, and the
    // command in the write stage
    always_comb begin
      if (checking && rst_n) begin
        for (int e = 0; e < MSHRS; e++) begin
          assert (!u_mshr.valid[e] || (c_valid && c_walk)
                  || u_mshr.c_line_vec[e] == (u_mshr.line[e] == c_line));
          assert (!(w_open && u_mshr.valid[e] && u_mshr.line[e] == w_line));
        end
        assert (!w_open || (!u_mshr.valid[w_entry] && u_mshr.c_same_line == (w_line == c_line)));
        assert (!w_join || (u_mshr.valid[w_entry] && u_mshr.line[w_entry] == w_line));
        assert (!u_mshr.seq_active || u_mshr.valid[u_mshr.seq_entry]);
        assert (!u_mshr.s2_valid || u_mshr.valid[u_mshr.s2_entry]);
        assert (!u_mshr.s2_valid || u_mshr.s2_last
                || (u_mshr.seq_active && u_mshr.seq_entry == u_mshr.s2_entry));
        assert (!(u_mshr.s2_valid && u_mshr.s2_last && u_mshr.seq_active
                  && u_mshr.seq_entry == u_mshr.s2_entry));
        for (int e = 0; e < MSHRS; e++) begin
          assert (u_mshr.busy[e] == ((u_mshr.seq_active && u_mshr.seq_entry == MSHR_W'(e))
                                     || (u_mshr.s2_valid && u_mshr.s2_entry == MSHR_W'(e))));
        end
      end
    end

    // fills stay in the rows of the slice's own sets
    always_comb begin
      if (checking && rst_n && fill_out_valid) begin
        assert (fill_out_req.row[SET_W-1:0] == {
          SLICE_W'(s), u_mshr.line[u_mshr.s2_entry][SLICE_SET_W-1:0]
        });
      end
    end

    // reachability
    always_comb begin
      if (checking && rst_n) begin
        cover (w_open && do_join && w_line == c_line);
        cover (u_mshr.valid[0] && u_mshr.valid[1] && u_mshr.valid[2]);
        cover (u_mshr.s2_fire && u_mshr.s2_last);
        cover (u_mshr.valid == '1 && act && want_open[s] && !match);
      end
    end
  end

endmodule
