interface glg_rsv_lane_if;
  import glg_pkg::*;

  logic valid;
  rsv_req_t req;

  modport src(output valid, output req);
  modport dst(input valid, input req);
endinterface
