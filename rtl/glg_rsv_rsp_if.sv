interface glg_rsv_rsp_if;
  import glg_pkg::*;

  logic valid;
  rsv_rsp_t rsp;

  modport src(output valid, output rsp);
  modport dst(input valid, input rsp);
endinterface
