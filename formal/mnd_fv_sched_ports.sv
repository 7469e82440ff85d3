// ============================================================================
// mnd_fv_sched_ports.sv : scheduler with flat ports for the equivalence miter
// ============================================================================

module mnd_fv_sched_ports
  import mnd_pkg::*;
#(
    // Zero drops the slice's decide assumption, to show the proof can fail
    parameter  bit          SLICE_INPUTS = 1'b1,
    parameter  int unsigned SLOTS        = 44,
    localparam int unsigned SLOT_W       = $clog2(SLOTS)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Router
    input  logic                          req_valid,
    input  mnd_req_t                      req,
    input  mnd_wdata_t                    req_wdata,
    input  logic                          req_prefetch,
    output logic        [NUM_CLASSES-1:0] req_credit,
    output logic        [  MAX_PORTS-1:0] req_pf_credit,
    output logic        [            1:0] pf_gen_held,
    output mnd_pf_evt_t                   pf_timeout,
    // Injected operations: fix-up MSHR, fix-up data array, scrub, maint, sweep
    input  logic        [            4:0] inject_valid,
    input  mnd_inject_t                   inject_op       [5],
    output logic        [            4:0] inject_ready,
    // Response space
    input  logic        [  MAX_PORTS-1:0] rd_space,
    input  logic        [  MAX_PORTS-1:0] wr_space,
    output logic                          take_valid,
    output logic        [     PORT_W-1:0] take_port,
    output logic                          take_read,
    // Lookup pipeline
    output logic                          issue_valid,
    output logic        [     SLOT_W-1:0] issue_slot,
    output mnd_op_e                       issue_op,
    output logic        [      SET_W-1:0] issue_set,
    output mnd_req_t                      issue_req,
    output mnd_inject_t                   issue_inject,
    input  logic                          probe_valid,
    input  logic        [     SLOT_W-1:0] probe_slot,
    input  logic        [LINE_ADDR_W-1:0] probe_line,
    input  logic                          probe_write,
    input  logic                          probe_prefetch,
    output logic                          replay_marker,
    output logic                          park_marker,
    output logic                          mshr_waiter,
    output mnd_wdata_t                    wdata,
    input  logic                          decide_valid,
    input  logic        [     SLOT_W-1:0] decide_slot,
    input  logic                          decide_replay,
    input  logic                          decide_park,
    input  logic                          decide_park_mshr,
    input  logic                          wake,
    input  logic                          init_done
);

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  mnd_slice_req_if slice_req ();
  mnd_inject_if fixup_mshr ();
  mnd_inject_if fixup_darray ();
  mnd_inject_if scrub ();
  mnd_inject_if maint ();
  mnd_inject_if sweep ();
  mnd_rsp_credit_if rsp_credit ();
  mnd_sched_pipe_if #(.SLOTS(SLOTS)) pipe ();

  mnd_slice_sched u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .slice_req   (slice_req.slice),
      .fixup_mshr  (fixup_mshr.sched),
      .fixup_darray(fixup_darray.sched),
      .scrub       (scrub.sched),
      .maint       (maint.sched),
      .sweep       (sweep.sched),
      .rsp_credit  (rsp_credit.sched),
      .pipe        (pipe.sched),
      .pf_gen_held (pf_gen_held),
      .pf_timeout  (pf_timeout)
  );

  // Router
  assign slice_req.valid = req_valid;
  assign slice_req.req = req;
  assign slice_req.wdata = req_wdata;
  assign slice_req.prefetch = req_prefetch;
  assign req_credit = slice_req.credit;
  assign req_pf_credit = slice_req.pf_credit;

  // Injected operations
  assign fixup_mshr.valid = inject_valid[0];
  assign fixup_mshr.op = inject_op[0];
  assign fixup_darray.valid = inject_valid[1];
  assign fixup_darray.op = inject_op[1];
  assign scrub.valid = inject_valid[2];
  assign scrub.op = inject_op[2];
  assign maint.valid = inject_valid[3];
  assign maint.op = inject_op[3];
  assign sweep.valid = inject_valid[4];
  assign sweep.op = inject_op[4];
  assign inject_ready = {
    sweep.ready, maint.ready, scrub.ready, fixup_darray.ready, fixup_mshr.ready
  };

  // Response space
  assign rsp_credit.rd_space = rd_space;
  assign rsp_credit.wr_space = wr_space;
  assign take_valid = rsp_credit.take_valid;
  assign take_port = rsp_credit.take_port;
  assign take_read = rsp_credit.take_read;

  // Lookup pipeline
  assign issue_valid = pipe.issue_valid;
  assign issue_slot = pipe.issue_slot;
  assign issue_op = pipe.issue_op;
  assign issue_set = pipe.issue_set;
  assign issue_req = pipe.issue_req;
  assign issue_inject = pipe.issue_inject;
  assign pipe.probe_valid = probe_valid;
  assign pipe.probe_slot = probe_slot;
  assign pipe.probe_line = probe_line;
  assign pipe.probe_write = probe_write;
  assign pipe.probe_prefetch = probe_prefetch;
  assign replay_marker = pipe.replay_marker;
  assign park_marker = pipe.park_marker;
  assign mshr_waiter = pipe.mshr_waiter;
  assign wdata = pipe.wdata;
  assign pipe.decide_valid = decide_valid;
  assign pipe.decide_slot = decide_slot;
  assign pipe.decide_replay = decide_replay;
  assign pipe.decide_park = decide_park;
  assign pipe.decide_park_mshr = decide_park_mshr;
  assign pipe.wake = wake;
  assign pipe.init_done = init_done;

  // ==========================================================================
  // Slice input assumptions
  // ==========================================================================
  // A trace starts in reset. In the slice the scheduler and the lookup
  // pipeline take equal copies of one registered reset, and decide_valid is
  // the pipeline's own reset register, so no decision arrives in the first
  // cycle after a reset.
  logic start_q = 1'b1;
  logic in_reset_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q    <= 1'b0;
    in_reset_q <= !rst_n;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_n);
    end
    if (SLICE_INPUTS && in_reset_q) begin
      assume (!decide_valid);
    end
  end

endmodule
