interface glg_sreq_if;
  import glg_pkg::*;

  logic  valid;
  logic  ready;
  sreq_t req;

  modport src(output valid, output req, input ready);
  modport dst(input valid, input req, output ready);
  modport mon(input valid, input req, input ready);
endinterface
