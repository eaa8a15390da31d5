interface glg_dram_if;
  import glg_pkg::*;

  logic row_valid;
  dram_row_t row;
  logic col_valid;
  dram_col_t col;
  logic wdata_valid;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wmask;
  logic [HALVES-1:0] wpoison;
  logic rdata_valid;
  logic [DATA_W-1:0] rdata;
  logic [HALVES-1:0] rerr;

  modport ctrl(
      output row_valid,
      output row,
      output col_valid,
      output col,
      output wdata_valid,
      output wdata,
      output wmask,
      output wpoison,
      input rdata_valid,
      input rdata,
      input rerr
  );
  modport phy(
      input row_valid,
      input row,
      input col_valid,
      input col,
      input wdata_valid,
      input wdata,
      input wmask,
      input wpoison,
      output rdata_valid,
      output rdata,
      output rerr
  );
endinterface
