// ============================================================================
// mnd_walk_if.sv : slice walker to lookup pipeline and MSHR file
// ============================================================================

interface mnd_walk_if #(
    parameter int unsigned NUM_MSHRS = mnd_pkg::DEF_MSHRS
);
  import mnd_pkg::*;

  // Selection of the walk in progress, held until the walk is done
  mnd_maint_sel_t                 sel;

  // One result per maintenance operation leaving S5
  logic                           result_valid;
  logic           [    SET_W-1:0] result_set;
  logic                           result_again;
  logic           [    WAY_W-1:0] result_next_way;

  // MSHR entries in use
  logic           [NUM_MSHRS-1:0] mshr_busy;

  // Memory writes held at the drain point, until each has its response
  logic                           write_snapshot;
  logic                           write_pending;

  modport walker(
      output sel,
      input result_valid,
      input result_set,
      input result_again,
      input result_next_way,
      input mshr_busy,
      output write_snapshot,
      input write_pending
  );
  modport pipe(
      input sel,
      output result_valid,
      output result_set,
      output result_again,
      output result_next_way
  );
  modport mon(
      input sel,
      input result_valid,
      input result_set,
      input result_again,
      input result_next_way,
      input mshr_busy,
      input write_snapshot,
      input write_pending
  );
endinterface
