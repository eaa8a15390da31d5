package glg_cache_pkg;
  import glg_pkg::*;

  // channel line address, split into the set of its slice and the tag
  localparam int LINE_W = DSEC_W - 2;
  localparam int LINE_TAG_W = LINE_W - SLICE_SET_W;
  localparam int SEC_W = $clog2(LINE_SECTORS);

  // miss status holding registers, fewer in the formal harness
`ifdef GLG_FORMAL_MSHRS
  localparam int MSHRS = `GLG_FORMAL_MSHRS;
`else
  localparam int MSHRS = 32;
`endif
  localparam int MSHR_W = $clog2(MSHRS);
  localparam int TARGETS = 8;
  localparam int TARGET_W = $clog2(TARGETS);
  localparam int COUNT_W = TARGET_W + 1;

  // Direct dram reads in flight, each holding a read response credit. The slots must cover
  // a loaded channel round trip at one read a cycle, or a non-allocating sweep stalls on them.
  localparam int DIRECT_SLOTS = 64;
  localparam int SLOT_W = $clog2(DIRECT_SLOTS);

  // dram tag: top bit set for a fill, then entry and sector
  localparam int FILL_TAG_BIT = DRAM_TAG_W - 1;

  // cpu to accelerator way ratio, encoded as the shift from cache ways to cpu ways
  typedef enum logic [1:0] {
    RATIO_1_1 = 2'd1,
    RATIO_1_3 = 2'd2,
    RATIO_1_7 = 2'd3
  } ratio_e;

  // tag state of one way of a set
  typedef struct packed {
    logic valid;
    logic [LINE_TAG_W-1:0] tag;
    logic [LINE_SECTORS-1:0] sector_valid;
    logic [LINE_SECTORS-1:0] sector_dirty;
  } way_tag_t;

  // replacement state of a set: true lru ranks for the cpu class, tree plru for accelerators
  localparam int PLRU_W = WAYS - 1;

  typedef struct packed {
    logic [WAYS-1:0][WAY_W-1:0] rank;
    logic [PLRU_W-1:0] plru;
  } repl_t;

  typedef struct packed {
    repl_t repl;
    way_tag_t [WAYS-1:0] way;
  } set_t;

  // write-back buffer
  localparam int WBS = 4;
  localparam int WB_W = $clog2(WBS);

  // request held by an mshr entry, applied to the fill buffer in order
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0] tag;
    req_kind_e kind;
    amo_op_e amo;
    logic amo_dword;
    logic [SEC_W-1:0] sector;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } target_t;

  // dram request from the tag pipeline, with the port's response address
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0] port_tag;
    dreq_t dreq;
  } cache_dreq_t;

  // one sector of the fill buffer, poison kept per granule
  typedef struct packed {
    logic [GRANULES-1:0] poison;
    logic [DATA_W-1:0]   data;
  } fill_sector_t;

endpackage
