package glg_pkg;

  // build size
`ifdef GLG_REDUCED
  localparam int NUM_PORTS = 4;
  localparam int NUM_PARTS = 2;
  localparam int SETS = 16;
  localparam int DRAM_CHAN_LOG2 = 26;
`else
  localparam int NUM_PORTS = 12;
  localparam int NUM_PARTS = 4;
  localparam int SETS = 1024;
  localparam int DRAM_CHAN_LOG2 = 31;
`endif

  // widths
  localparam int ADDR_W = 40;
  localparam int DATA_W = 256;
  localparam int STRB_W = DATA_W / 8;
  localparam int ID_W = 8;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_SIZE_W = 3;
  localparam int AXI_BURST_W = 2;
  localparam int AXI_CACHE_W = 4;
  localparam int AXI_RESP_W = 2;
  localparam int AWUSER_W = 4;
  localparam int BUSER_W = 64;
  localparam int RUSER_W = 1;
  localparam int PORT_W = 4;
  localparam int PART_W = 2;
  localparam int QUADS = 4;
  localparam int QUAD_W = 2;
  localparam int WAYS = 16;
  localparam int WAY_W = 4;
  localparam int SET_W = $clog2(SETS);
  localparam int ROW_W = WAY_W + SET_W;
  localparam int ROWS = WAYS * SETS;

  // two cache slices per partition, each over a dram channel of its own; channel c is
  // slice c[0] of partition c >> 1, and the slice is the top bit of the set index
  localparam int SLICES = 2;
  localparam int SLICE_W = $clog2(SLICES);
  localparam int NUM_CHANS = NUM_PARTS * SLICES;
  localparam int CHAN_IDX_W = $clog2(NUM_CHANS);
  localparam int SLICE_SETS = SETS / SLICES;
  localparam int SLICE_SET_W = SET_W - SLICE_W;
  localparam int SECTOR_BYTES = 32;
  localparam int SECTOR_LOG2 = $clog2(SECTOR_BYTES);
  localparam int LINE_SECTORS = 4;

  // bytes one beat moves (0 to 32), and the scrub interval register
  localparam int BEAT_BYTES_W = $clog2(STRB_W + 1);
  localparam int SCRUB_INTERVAL_W = 24;

  // granule ecc: (39,32) secded, two granules per 64-bit bank word
  localparam int GRANULE_W = 32;
  localparam int GRANULE_BYTES = GRANULE_W / 8;
  localparam int GRANULES = DATA_W / GRANULE_W;
  localparam int CHECK_W = 7;
  localparam int CODE_W = GRANULE_W + CHECK_W;
  localparam int BANK_W = 2 * CODE_W;
  localparam int QROW_W = 4 * BANK_W;

  // outstanding sectors per port and direction
  localparam int OUTSTANDING = 64;
  localparam int TAG_W = $clog2(OUTSTANDING);

  // sectors bound to one frame parity per port, and the best-effort ways to finish one:
  // beats answered by the port and sector responses of each direction, and the second
  // beat of a compressed pair, which its pair's response completes with the first
  localparam int INFLIGHT_W = 16;
  localparam int BE_DONE_N = 6;
  localparam int BE_DONE_RD_LOCAL = 0;
  localparam int BE_DONE_RD_RSP = 1;
  localparam int BE_DONE_WR_LOCAL = 2;
  localparam int BE_DONE_WR_RSP = 3;
  localparam int BE_DONE_RD_PAIR = 4;
  localparam int BE_DONE_WR_PAIR = 5;

  // a compressed dram cube sector: one block in one 16-byte half of a dram sector
  localparam int HALVES = 2;
  localparam int HALF_W = DATA_W / HALVES;
  localparam int BFP_ENC_LAT = 2;
  localparam int HALF_BYTES = STRB_W / HALVES;
  localparam int HALF_GRANULES = GRANULES / HALVES;

  // dram channel
  localparam int DSEC_W = DRAM_CHAN_LOG2 - SECTOR_LOG2;
  localparam int DRAM_BANKS = 16;
  localparam int DRAM_BANK_W = 4;
  localparam int DRAM_COL_W = 6;
  localparam int DRAM_ROW_W = DSEC_W - DRAM_COL_W - DRAM_BANK_W;
  localparam int DRAM_TAG_W = 8;

  // address map
  localparam logic [ADDR_W-1:0] DRAM_LINEAR_BASE = 40'h00_0000_0000;
  localparam logic [ADDR_W-1:0] SCRATCH_BASE = 40'h10_0000_0000;
  localparam logic [ADDR_W-1:0] SRAM_CUBE_BASE = 40'h20_0000_0000;
  localparam logic [ADDR_W-1:0] DRAM_CUBE_BASE = 40'h30_0000_0000;
  localparam int SCRATCH_WINDOW_LOG2 = 21;
  localparam int CUBE_WINDOW_LOG2 = 30;
  localparam int DRAM_TILE_LOG2 = 11;
  localparam int DRAM_LINEAR_LOG2 = DRAM_CHAN_LOG2 + CHAN_IDX_W;

  // reserved class timing, in cycles
  localparam int RSV_RD_LAT = 16;
  localparam int RSV_WR_LAT = 12;
  localparam int RSV_REQ_LEAD = 2;
  localparam int RSV_RSP_LAG = 4;
  localparam int RSV_BOOK_MIN = 3;
  localparam int RSV_BOOK_MAX = RSV_RD_LAT - RSV_RSP_LAG - 1;
  localparam int RSV_WINDOW = RSV_BOOK_MAX - RSV_BOOK_MIN + 1;
  localparam int GRANT_LEAD = 13;
  localparam int GRANT_PIPE = 1;
  localparam int SLOT_LOOKAHEAD = 16;
  localparam int LOCAL_LEAD = 2;

  // lanes and response sources per partition: four quadrants, then one per slice
  localparam int PART_RSP_SRCS = QUADS + SLICES;
  localparam int PART_LANES = QUADS + SLICES;

  // scratchpad split, in ways
  localparam int SPLIT_W = $clog2(WAYS + 1);

  // slot table
  localparam int SLOT_ENTRIES = 64;
  localparam int SLOT_IDX_W = 6;
  localparam int SLOT_DUR_W = 8;

  typedef enum logic [1:0] {
    REQ_READ   = 2'd0,
    REQ_WRITE  = 2'd1,
    REQ_ATOMIC = 2'd2
  } req_kind_e;

  // awuser opcode
  typedef enum logic [AWUSER_W-1:0] {
    AMO_NONE = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_SMIN = 4'd2,
    AMO_SMAX = 4'd3,
    AMO_UMIN = 4'd4,
    AMO_UMAX = 4'd5,
    AMO_SWAP = 4'd6,
    AMO_CAS  = 4'd7
  } amo_op_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // best-effort sector request, port to partition, where poison marks the granules that a
  // fill write stores as poisoned
  typedef struct packed {
    logic [GRANULES-1:0] poison;
    logic internal;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0] tag;
    req_kind_e kind;
    amo_op_e amo;
    logic amo_dword;
    logic dram;
    logic alloc;
    logic accel;
    logic [PART_W-1:0] part;
    logic [SLICE_W-1:0] slice;
    logic [QUAD_W-1:0] quad;
    logic [ROW_W-1:0] row;
    logic [DSEC_W-1:0] dsec;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } sreq_t;

  // read sector response, partition to port: err is an error other than poison (a row in
  // hand-over), and poison is flagged per 16-byte half, so that a compressed block is
  // poisoned only by its own half
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0] tag;
    logic err;
    logic [HALVES-1:0] poison;
    logic [DATA_W-1:0] data;
  } rrsp_t;

  // write acknowledgement, partition to port
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0] tag;
    logic err;
    logic [BUSER_W-1:0] old;
  } wrsp_t;

  // decoded sector address
  localparam int CUBE_MAP_LAT = 3;

  // comp marks a compressed dram cube sector, whose block is half `half` of dram sector dsec
  // with elements of 8 bytes when elem8 is set
  typedef struct packed {
    logic decerr;
    logic dram;
    logic comp;
    logic half;
    logic elem8;
    logic [PART_W-1:0] part;
    logic [SLICE_W-1:0] slice;
    logic [QUAD_W-1:0] quad;
    logic [ROW_W-1:0] row;
    logic [DSEC_W-1:0] dsec;
  } map_t;

  // reserved lane request, one per partition quadrant and bank cycle
  typedef struct packed {
    logic write;
    logic [PORT_W-1:0] port;
    logic [ROW_W-1:0] row;
    logic [GRANULES-1:0] gmask;
    logic [DATA_W-1:0] data;
  } rsv_req_t;

  // reserved read return, quadrant to port
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic poison;
    logic [DATA_W-1:0] data;
  } rsv_rsp_t;

  // owners of the four physical quadrants of one bank cycle
  typedef struct packed {
    logic [QUADS-1:0] valid;
    logic [QUADS-1:0][PORT_W-1:0] owner;
  } grant_t;

  // slot table entry: owners of the four rotating slots, and a check bit that makes the
  // entry, the bit and the entry number together of even parity
  typedef struct packed {
    logic check;
    logic [QUADS-1:0] valid;
    logic [QUADS-1:0][PORT_W-1:0] owner;
  } slot_entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // the check bit is not part of its own parity
  function automatic logic slot_check(slot_entry_t entry, logic [SLOT_IDX_W-1:0] index);
    return ^{entry.valid, entry.owner, index};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic slot_entry_ok(slot_entry_t entry, logic [SLOT_IDX_W-1:0] index);
    return entry.check == slot_check(entry, index);
  endfunction

  // lockstep copies and the ownership check
  localparam int LOCKSTEP_DELAY = 2;
  localparam int SAFE_PART_GROUPS = 4;
  localparam int SAFE_XBAR_GROUPS = 3;
  localparam int SAFE_GROUP_W = 3;
  localparam int SAFE_INDEX_W = 16;

  typedef enum logic [SAFE_GROUP_W-1:0] {
    SAFE_SCHED  = 3'd0,
    SAFE_ARB    = 3'd1,
    SAFE_PARITY = 3'd2,
    SAFE_OWNER  = 3'd3,
    SAFE_XREQ   = 3'd4,
    SAFE_XRRSP  = 3'd5,
    SAFE_XWRSP  = 3'd6
  } safe_group_e;

  typedef enum logic [1:0] {
    SAFE_TEST_COMPARE = 2'd0,
    SAFE_TEST_PARITY  = 2'd1,
    SAFE_TEST_OWNER   = 2'd2
  } safe_test_e;

  // self-test request, valid for one cycle
  typedef struct packed {
    logic valid;
    safe_test_e mode;
    safe_group_e group;
    logic [PART_W-1:0] part;
    logic [QUAD_W-1:0] quad;
    logic [SAFE_INDEX_W-1:0] index;
  } safe_test_t;

  // The group is matched only in COMPARE mode, and the partition only for partition groups.
  // PARITY and OWNER requests are decoded with SAFE_PARITY and SAFE_OWNER.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic safe_test_hit(safe_test_t test, safe_test_e mode, safe_group_e group,
                                         logic [PART_W-1:0] part);
    logic group_hit;
    logic part_hit;
    group_hit = mode != SAFE_TEST_COMPARE || test.group == group;
    part_hit  = group >= SAFE_XREQ || test.part == part;
    return test.valid && test.mode == mode && group_hit && part_hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // source of a bank access: a port sector or an internal engine
  typedef struct packed {
    logic internal;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0] tag;
  } src_t;

  typedef enum logic [1:0] {
    BANK_READ = 2'd0,
    BANK_WRITE = 2'd1,
    BANK_RMW = 2'd2,
    BANK_RMW_WRITE = 2'd3
  } bank_op_e;

  // best-effort bank command for one quadrant and bank cycle
  typedef struct packed {
    logic [GRANULES-1:0] poison;
    bank_op_e op;
    src_t src;
    logic [ROW_W-1:0] row;
    amo_op_e amo;
    logic amo_dword;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } bank_cmd_t;

  // poison per 16-byte half, set when any granule of the half is uncorrectable
  typedef struct packed {
    src_t src;
    logic [HALVES-1:0] poison;
    logic [DATA_W-1:0] data;
  } bank_rd_t;

  typedef struct packed {
    src_t src;
    logic err;
    logic [BUSER_W-1:0] old;
  } bank_ack_t;

  // dram channel request, partition side, with poison and read error per 16-byte half
  typedef struct packed {
    logic write;
    logic [DSEC_W-1:0] dsec;
    logic [DRAM_TAG_W-1:0] tag;
    logic [STRB_W-1:0] mask;
    logic [HALVES-1:0] poison;
    logic [DATA_W-1:0] data;
  } dreq_t;

  typedef struct packed {
    logic [DRAM_TAG_W-1:0] tag;
    logic [HALVES-1:0] err;
    logic [DATA_W-1:0] data;
  } drsp_t;

  // dram row and column commands
  typedef enum logic [1:0] {
    ROW_ACT = 2'd0,
    ROW_PRE = 2'd1,
    ROW_REF = 2'd2
  } row_cmd_e;

  typedef struct packed {
    row_cmd_e cmd;
    logic [DRAM_BANK_W-1:0] bank;
    logic [DRAM_ROW_W-1:0] row;
  } dram_row_t;

  typedef struct packed {
    logic write;
    logic auto_pre;
    logic [DRAM_BANK_W-1:0] bank;
    logic [DRAM_COL_W-1:0] col;
  } dram_col_t;

  // dram timing set, one per channel, in cycles
  typedef struct packed {
    logic [7:0]  t_rcd;
    logic [7:0]  t_rp;
    logic [7:0]  t_ras;
    logic [7:0]  t_rc;
    logic [7:0]  t_rrd_s;
    logic [7:0]  t_rrd_l;
    logic [7:0]  t_faw;
    logic [7:0]  t_ccd_s;
    logic [7:0]  t_ccd_l;
    logic [7:0]  t_wtr_s;
    logic [7:0]  t_wtr_l;
    logic [7:0]  t_rtw;
    logic [7:0]  t_wr;
    logic [7:0]  t_rtp;
    logic [7:0]  rl;
    logic [7:0]  wl;
    logic [9:0]  t_rfcpb;
    logic [15:0] t_refipb;
    logic [3:0]  ref_postpone;
    logic [7:0]  age_cap;
    logic [5:0]  wr_high;
    logic [5:0]  wr_low;
  } dram_timing_t;

  // cube layout of one partition
  typedef struct packed {
    logic [3:0] bins_log2;
    logic [3:0] chirps_log2;
    logic [8:0] chans;
    logic elem8;
    logic compress;
    logic [7:0] blk_r0;
    logic [3:0] blk_rn_log2;
    logic [8:0] blk_c0;
    logic [9:0] blk_cn;
    logic [7:0] blk_v0;
    logic [8:0] blk_vn;
    logic [ROW_W-1:0] base_row;
    logic [ADDR_W-1:DRAM_TILE_LOG2] dram_base;
    logic [2:0] tile_r_log2;
    logic [2:0] tile_c_log2;
    logic [2:0] tile_v_log2;
  } cube_cfg_t;

  // active mode of one partition
  typedef struct packed {
    logic [SPLIT_W-1:0] split;
    cube_cfg_t cube;
    logic [SLOT_IDX_W-1:0] slot_len_m1;
    logic [SLOT_DUR_W-1:0] slot_dur_m1;
    logic ratio_en;
    logic [WAYS-1:0] cpu_mask;
    logic [WAYS-1:0] acc_mask;
    logic [7:0] thr_low;
    logic [7:0] thr_high;
    logic [15:0] interval;
  } part_cfg_t;

  typedef struct packed {
    logic reserved;
    logic accel;
  } port_cfg_t;

  // error and deadline events, one bus per port and per partition, with the ecc events
  // of all quadrants of a partition reported in one cycle as counts
  localparam int ECC_COUNT_W = $clog2(QUADS + 1);

  // A port counts its error beats of one cycle: a best-effort port can return a read
  // decode error, the two beats of a compressed pair and a write error together.
  localparam int PORT_ERR_COUNT_W = 2;

  typedef struct packed {
    logic [PORT_ERR_COUNT_W-1:0] decerr;
    logic [PORT_ERR_COUNT_W-1:0] slverr;
    logic [ECC_COUNT_W-1:0] ecc_single;
    logic [ECC_COUNT_W-1:0] ecc_double;
    logic dram_err;
    logic rsv_conflict;
    logic rsv_late;
    logic rsv_nogrant;
    logic [ADDR_W-1:0] addr;
  } event_t;

  // register port and timing-engine time
  localparam int APB_ADDR_W = 16;
  localparam int REG_W = 32;
  localparam int REG_STRB_W = REG_W / 8;
  localparam int TIME_W = 64;

  // halves of a sector that hold a poisoned granule
  function automatic logic [HALVES-1:0] poisoned_halves(logic [GRANULES-1:0] granules);
    logic [HALVES-1:0] halves;
    for (int h = 0; h < HALVES; h++) begin
      halves[h] = granules[h*HALF_GRANULES+:HALF_GRANULES] != '0;
    end
    return halves;
  endfunction

  // register write: the byte lanes selected by the strobes take the new data
  function automatic logic [REG_W-1:0] strobe_merge(logic [REG_W-1:0] old, logic [REG_W-1:0] data,
                                                    logic [REG_STRB_W-1:0] strb);
    logic [REG_W-1:0] word;
    for (int b = 0; b < REG_STRB_W; b++) begin
      word[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return word;
  endfunction

endpackage
