package glg_rsv_pkg;
  import glg_pkg::*;

  // sizes
  localparam int SADDR_W = ADDR_W - SECTOR_LOG2;
  localparam int DEC_DEPTH = 8;
  localparam int DEC_CNT_W = $clog2(DEC_DEPTH + 1);
  localparam int RET_SLOTS = 32;
  localparam int SLOT_W = $clog2(RET_SLOTS);
  localparam int AW_DEPTH = 4;
  localparam int B_DEPTH = 16;
  localparam int PERIOD_W = SLOT_IDX_W + SLOT_DUR_W + 1;
  localparam int WPAY_ENTRIES = 16;
  localparam int WPAY_W = $clog2(WPAY_ENTRIES);

  // bank cycles ahead of the grant seen at the port input
  localparam int GRANT_AHEAD = GRANT_LEAD - GRANT_PIPE;

  // release to read return, and booking to response valid
  localparam int RET_LAG = RSV_REQ_LEAD + RSV_RSP_LAG;
  localparam int R_DUE = RSV_RD_LAT - 1;
  localparam int B_DUE = RSV_WR_LAT - 1;

  // burst as seen by the address generator
  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic atomic;
    logic epoch;
  } rsv_burst_t;

  // one beat's sector, before and after decode
  typedef struct packed {
    logic first;
    logic last;
    logic epoch;
    logic atomic;
    logic [ID_W-1:0] id;
    logic [SADDR_W-1:0] saddr;
  } rsv_beat_t;

  typedef struct packed {
    rsv_beat_t beat;
    logic decerr;
    logic dram;
    logic [PART_W-1:0] part;
    logic [QUAD_W-1:0] quad;
    logic [ROW_W-1:0] row;
  } rsv_sector_t;

  // write payload held from booking to release
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [GRANULES-1:0] gmask;
    logic [DATA_W-1:0] data;
  } rsv_wpay_t;

endpackage
