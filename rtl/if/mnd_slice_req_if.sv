// ============================================================================
// mnd_slice_req_if.sv : credited line request channel into a slice
// ============================================================================

interface mnd_slice_req_if;
  import mnd_pkg::*;

  logic                   valid;
  mnd_req_t               req;
  mnd_wdata_t             wdata;
  logic [NUM_CLASSES-1:0] credit;

  modport router(output valid, output req, output wdata, input credit);
  modport slice(input valid, input req, input wdata, output credit);
  modport mon(input valid, input req, input wdata, input credit);
endinterface
