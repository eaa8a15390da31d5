interface glg_wrsp_if;
  import glg_pkg::*;

  logic  valid;
  logic  ready;
  wrsp_t rsp;

  modport src(output valid, output rsp, input ready);
  modport dst(input valid, input rsp, output ready);
  modport mon(input valid, input rsp, input ready);
endinterface
