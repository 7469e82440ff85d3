// ============================================================================
// mnd_inject_if.sv : operation injection into the slice scheduler
// ============================================================================

interface mnd_inject_if;
  import mnd_pkg::*;

  logic        valid;
  logic        ready;
  mnd_inject_t op;

  modport src(output valid, output op, input ready);
  modport sched(input valid, input op, output ready);
  modport mon(input valid, input op, input ready);
endinterface
