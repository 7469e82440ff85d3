// ============================================================================
// mnd_evt_if.sv : slice counter and error events to the register file
// ============================================================================

interface mnd_evt_if;
  import mnd_pkg::*;

  mnd_count_evt_t count;
  mnd_err_evt_t   err;
  logic           init_done;
  logic           poison_full;

  modport slice(output count, output err, output init_done, output poison_full);
  modport regfile(input count, input err, input init_done, input poison_full);
endinterface
