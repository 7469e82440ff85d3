// ============================================================================
// mnd_sched_pipe_if.sv : slice scheduler to lookup pipeline
// ============================================================================

interface mnd_sched_pipe_if #(
    parameter int unsigned SLOTS = 44
);
  import mnd_pkg::*;

  localparam int unsigned SLOT_W = $clog2(SLOTS);

  // Issue into S1
  logic                          issue_valid;
  logic        [     SLOT_W-1:0] issue_slot;
  mnd_op_e                       issue_op;
  logic        [      SET_W-1:0] issue_set;
  mnd_req_t                      issue_req;
  mnd_inject_t                   issue_inject;

  // S3 probe of the slot pool, answered during S4
  logic                          probe_valid;
  logic        [     SLOT_W-1:0] probe_slot;
  logic        [LINE_ADDR_W-1:0] probe_line;
  logic                          probe_write;
  // The probed operation is a prefetch, which holds no slot and meets the
  // markers of every slot of its line
  logic                          probe_prefetch;
  logic                          replay_marker;
  logic                          park_marker;
  logic                          mshr_waiter;

  // Write data of the probed request, valid during its S5
  mnd_wdata_t                    wdata;

  // S4 outcome
  logic                          decide_valid;
  logic        [     SLOT_W-1:0] decide_slot;
  logic                          decide_replay;
  logic                          decide_park;
  logic                          decide_park_mshr;

  // Pipeline status
  logic                          wake;
  logic                          init_done;

  modport sched(
      output issue_valid,
      output issue_slot,
      output issue_op,
      output issue_set,
      output issue_req,
      output issue_inject,
      input probe_valid,
      input probe_slot,
      input probe_line,
      input probe_write,
      input probe_prefetch,
      output replay_marker,
      output park_marker,
      output mshr_waiter,
      output wdata,
      input decide_valid,
      input decide_slot,
      input decide_replay,
      input decide_park,
      input decide_park_mshr,
      input wake,
      input init_done
  );
  modport pipe(
      input issue_valid,
      input issue_slot,
      input issue_op,
      input issue_set,
      input issue_req,
      input issue_inject,
      output probe_valid,
      output probe_slot,
      output probe_line,
      output probe_write,
      output probe_prefetch,
      input replay_marker,
      input park_marker,
      input mshr_waiter,
      input wdata,
      output decide_valid,
      output decide_slot,
      output decide_replay,
      output decide_park,
      output decide_park_mshr,
      output wake,
      output init_done
  );
  modport mon(
      input issue_valid,
      input issue_slot,
      input issue_op,
      input issue_set,
      input issue_req,
      input issue_inject,
      input probe_valid,
      input probe_slot,
      input probe_line,
      input probe_write,
      input probe_prefetch,
      input replay_marker,
      input park_marker,
      input mshr_waiter,
      input wdata,
      input decide_valid,
      input decide_slot,
      input decide_replay,
      input decide_park,
      input decide_park_mshr,
      input wake,
      input init_done
  );
endinterface
