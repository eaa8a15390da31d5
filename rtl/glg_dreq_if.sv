interface glg_dreq_if;
  import glg_pkg::*;

  logic  req_valid;
  logic  req_ready;
  dreq_t req;
  // port of a read, for the scheduler's share of its read queue per port
  logic  [PORT_W-1:0] req_port;
  logic  rsp_valid;
  drsp_t rsp;

  modport client(output req_valid, output req, output req_port, input req_ready, input rsp_valid, input rsp);
  modport sched(input req_valid, input req, input req_port, output req_ready, output rsp_valid, output rsp);
endinterface
