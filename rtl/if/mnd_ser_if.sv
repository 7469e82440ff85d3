// ============================================================================
// mnd_ser_if.sv : serialization record at the lookup pipeline's S4 output
// ============================================================================

interface mnd_ser_if;
  import mnd_pkg::*;

  logic     valid;
  mnd_ser_t rec;

  modport pipe(output valid, output rec);
  modport mon(input valid, input rec);
endinterface
