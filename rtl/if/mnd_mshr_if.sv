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
  // Prefetch limits, from registers and the S5 command of the same cycle:
  // at least pf_min_free entries free, and room under the slice's and each
  // partition's cap of prefetch-holding entries
  logic                   s4_pf_free_ok;
  logic                   s4_pf_slice_room;
  logic [NUM_PARTS-1:0]   s4_pf_part_room;

  // S5 command, never refused
  logic                   cmd_valid;
  mnd_mshr_cmd_t          cmd;
  // The S5 command is the first demand read merged into a prefetch's entry,
  // and the partition of that prefetch
  logic                   cmd_pf_useful;
  logic [PART_W-1:0]      cmd_pf_part;

  // Entry that the next allocation takes, and the entries in use
  logic [MSHR_W-1:0]      alloc_id;
  logic [MAX_MSHRS-1:0]   busy;

  // An MSHR retired its line or became free
  logic                   wake;

  modport pipe(
      output s4_valid, output s4_line, output s4_write, output s4_full,
      input s4_match, input s4_match_id, input s4_match_bypass, input s4_merge_ok,
      input s4_alloc_ok, input s4_alloc_spare, input s4_poisoned,
      input s4_pf_free_ok, input s4_pf_slice_room, input s4_pf_part_room,
      output cmd_valid, output cmd, input cmd_pf_useful, input cmd_pf_part,
      input alloc_id, input busy, input wake
  );
  modport mshr(
      input s4_valid, input s4_line, input s4_write, input s4_full,
      output s4_match, output s4_match_id, output s4_match_bypass, output s4_merge_ok,
      output s4_alloc_ok, output s4_alloc_spare, output s4_poisoned,
      output s4_pf_free_ok, output s4_pf_slice_room, output s4_pf_part_room,
      input cmd_valid, input cmd, output cmd_pf_useful, output cmd_pf_part,
      output alloc_id, output busy, output wake
  );
  modport mon(
      input s4_valid, input s4_line, input s4_write, input s4_full,
      input s4_match, input s4_match_id, input s4_match_bypass, input s4_merge_ok,
      input s4_alloc_ok, input s4_alloc_spare, input s4_poisoned,
      input s4_pf_free_ok, input s4_pf_slice_room, input s4_pf_part_room,
      input cmd_valid, input cmd, input cmd_pf_useful, input cmd_pf_part,
      input alloc_id, input busy, input wake
  );
endinterface
