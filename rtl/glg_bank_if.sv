interface glg_bank_if;
  import glg_pkg::*;

  // commands, registered by the caller one cycle ahead of the bank cycle
  logic [QUADS-1:0] cmd_valid;
  bank_cmd_t [QUADS-1:0] cmd;
  logic [QUADS-1:0] rsv_valid;
  rsv_req_t [QUADS-1:0] rsv;

  // results
  logic [QUADS-1:0] rd_valid;
  bank_rd_t [QUADS-1:0] rd;
  logic [QUADS-1:0] ack_valid;
  bank_ack_t [QUADS-1:0] ack;
  logic [QUADS-1:0] rsv_rd_valid;
  rsv_rsp_t [QUADS-1:0] rsv_rd;

  // read-merge-write state per quadrant
  logic [QUADS-1:0] rmw_busy;
  logic [QUADS-1:0][ROW_W-1:0] rmw_row;
  logic [QUADS-1:0] rmw_wr_ready;

  // background scrub requests
  logic [QUADS-1:0] scrub_valid;
  logic [QUADS-1:0][ROW_W-1:0] scrub_row;

  logic init_done;

  modport arb(
      output cmd_valid,
      output cmd,
      output rsv_valid,
      output rsv,
      input rd_valid,
      input rd,
      input ack_valid,
      input ack,
      input rsv_rd_valid,
      input rsv_rd,
      input rmw_busy,
      input rmw_row,
      input rmw_wr_ready,
      input scrub_valid,
      input scrub_row,
      input init_done
  );
  modport bank(
      input cmd_valid,
      input cmd,
      input rsv_valid,
      input rsv,
      output rd_valid,
      output rd,
      output ack_valid,
      output ack,
      output rsv_rd_valid,
      output rsv_rd,
      output rmw_busy,
      output rmw_row,
      output rmw_wr_ready,
      output scrub_valid,
      output scrub_row,
      output init_done
  );
endinterface
