// ============================================================================
// mnd_slice_req_if.sv : credited line request channel into a slice
// ============================================================================

interface mnd_slice_req_if;
  import mnd_pkg::*;

  logic                   valid;
  mnd_req_t               req;
  mnd_wdata_t             wdata;
  logic [NUM_CLASSES-1:0] credit;

  // The request is a prefetch for the slice's prefetch FIFO, and the credit
  // of each port's one FIFO entry comes back when that entry leaves
  logic                   prefetch;
  logic [MAX_PORTS-1:0]   pf_credit;

  modport router(output valid, output req, output wdata, output prefetch, input credit,
                 input pf_credit);
  modport slice(input valid, input req, input wdata, input prefetch, output credit,
                output pf_credit);
  modport mon(input valid, input req, input wdata, input prefetch, input credit,
              input pf_credit);
endinterface
