// ============================================================================
// mnd_maint_if.sv : maintenance command channel to a slice walker
// ============================================================================

interface mnd_maint_if;
  import mnd_pkg::*;

  logic           valid;
  logic           ready;
  mnd_maint_cmd_t cmd;
  logic           done;

  modport engine(output valid, output cmd, input ready, input done);
  modport walker(input valid, input cmd, output ready, output done);
endinterface
