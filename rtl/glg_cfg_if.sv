interface glg_cfg_if;
  import glg_pkg::*;

  // active modes, and the set they replaced at the last frame start
  part_cfg_t [NUM_PARTS-1:0] part;
  part_cfg_t [NUM_PARTS-1:0] part_prev;
  slot_entry_t [NUM_PARTS-1:0][SLOT_ENTRIES-1:0] slots;
  port_cfg_t [NUM_PORTS-1:0] port;
  logic frame_parity;

  // dram channels
  logic [NUM_CHANS-1:0] dram_enable;
  dram_timing_t [NUM_CHANS-1:0] dram_timing;

  // scrub and ecc
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval;
  logic ecc_single_mask;

  modport regs(
      output part,
      output part_prev,
      output slots,
      output port,
      output frame_parity,
      output dram_enable,
      output dram_timing,
      output scrub_interval,
      output ecc_single_mask
  );
  modport unit(
      input part,
      input part_prev,
      input slots,
      input port,
      input frame_parity,
      input dram_enable,
      input dram_timing,
      input scrub_interval,
      input ecc_single_mask
  );
endinterface
