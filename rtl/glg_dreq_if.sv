interface glg_dreq_if;
  import glg_pkg::*;

  logic  req_valid;
  logic  req_ready;
  dreq_t req;
  logic  rsp_valid;
  drsp_t rsp;

  modport client(output req_valid, output req, input req_ready, input rsp_valid, input rsp);
  modport sched(input req_valid, input req, output req_ready, output rsp_valid, output rsp);
endinterface
