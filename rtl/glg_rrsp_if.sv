interface glg_rrsp_if;
  import glg_pkg::*;

  logic  valid;
  logic  ready;
  rrsp_t rsp;

  modport src(output valid, output rsp, input ready);
  modport dst(input valid, input rsp, output ready);
  modport mon(input valid, input rsp, input ready);
endinterface
