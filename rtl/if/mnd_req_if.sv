// ============================================================================
// mnd_req_if.sv : line request channel with valid and ready
// ============================================================================

interface mnd_req_if;
  import mnd_pkg::*;

  logic       valid;
  logic       ready;
  mnd_req_t   req;
  mnd_wdata_t wdata;

  modport src(output valid, output req, output wdata, input ready);
  modport dst(input valid, input req, input wdata, output ready);
  modport mon(input valid, input req, input wdata, input ready);
endinterface
