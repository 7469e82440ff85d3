// ============================================================================
// mnd_reg_write_if.sv : register writes from the APB access block
// ============================================================================

interface mnd_reg_write_if;
  import mnd_reg_pkg::*;

  mnd_reg_write_t write;

  modport access(output write);
  modport target(input write);
endinterface
