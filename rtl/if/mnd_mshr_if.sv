// ============================================================================
// mnd_mshr_if.sv : lookup and dispatch between pipeline and MSHR file
// ============================================================================

interface mnd_mshr_if;
  import mnd_pkg::*;

  // S4 lookup, answered in the same cycle
  logic                   s4_valid;
  logic [LINE_ADDR_W-1:0] s4_line;
  logic                   s4_write;
  logic                   s4_full;
  logic                   s4_match;
  logic [MSHR_W-1:0]      s4_match_id;
  logic                   s4_match_bypass;
  logic                   s4_merge_ok;
  logic                   s4_alloc_ok;
  // A free entry beyond the one kept for refetch fix-ups
  logic                   s4_alloc_spare;
  logic                   s4_poisoned;

  // S5 command, never refused
  logic                   cmd_valid;
  mnd_mshr_cmd_t          cmd;

  // Entry that the next allocation takes, and the entries in use
  logic [MSHR_W-1:0]      alloc_id;
  logic [MAX_MSHRS-1:0]   busy;

  // An MSHR retired its line or became free
  logic                   wake;

  modport pipe(
      output s4_valid, output s4_line, output s4_write, output s4_full,
      input s4_match, input s4_match_id, input s4_match_bypass, input s4_merge_ok,
      input s4_alloc_ok, input s4_alloc_spare, input s4_poisoned,
      output cmd_valid, output cmd,
      input alloc_id, input busy, input wake
  );
  modport mshr(
      input s4_valid, input s4_line, input s4_write, input s4_full,
      output s4_match, output s4_match_id, output s4_match_bypass, output s4_merge_ok,
      output s4_alloc_ok, output s4_alloc_spare, output s4_poisoned,
      input cmd_valid, input cmd,
      output alloc_id, output busy, output wake
  );
  modport mon(
      input s4_valid, input s4_line, input s4_write, input s4_full,
      input s4_match, input s4_match_id, input s4_match_bypass, input s4_merge_ok,
      input s4_alloc_ok, input s4_alloc_spare, input s4_poisoned,
      input cmd_valid, input cmd,
      input alloc_id, input busy, input wake
  );
endinterface
