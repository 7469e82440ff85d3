// ============================================================================
// mnd_wack_if.sv : write acknowledgement channel
// ============================================================================

interface mnd_wack_if;
  import mnd_pkg::*;

  logic      valid;
  logic      ready;
  mnd_wack_t ack;

  modport src(output valid, output ack, input ready);
  modport dst(input valid, input ack, output ready);
  modport mon(input valid, input ack, input ready);
endinterface
