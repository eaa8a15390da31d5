interface glg_rsv_port_if;
  import glg_pkg::*;

  logic valid;
  logic [PART_W-1:0] part;
  logic [QUAD_W-1:0] quad;
  rsv_req_t req;

  modport src(output valid, output part, output quad, output req);
  modport dst(input valid, input part, input quad, input req);
endinterface
