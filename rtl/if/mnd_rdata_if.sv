// ============================================================================
// mnd_rdata_if.sv : read data beat channel
// ============================================================================

interface mnd_rdata_if;
  import mnd_pkg::*;

  logic       valid;
  logic       ready;
  mnd_rdata_t beat;

  modport src(output valid, output beat, input ready);
  modport dst(input valid, input beat, output ready);
  modport mon(input valid, input beat, input ready);
endinterface
