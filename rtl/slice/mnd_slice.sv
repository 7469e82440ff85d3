// ============================================================================
// mnd_slice.sv : one cache slice
// ============================================================================

module mnd_slice
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SETS    = DEF_SETS,
    parameter int unsigned NUM_WAYS    = DEF_WAYS,
    parameter int unsigned NUM_MSHRS   = DEF_MSHRS,
    parameter int unsigned NUM_PORTS   = DEF_PORTS,
    parameter int unsigned SLICE_INDEX = 0
) (
    input logic clk,
    input logic rst_top_n,

    mnd_slice_req_if.slice slice_req,
    mnd_rdata_if.src       port_rdata[NUM_PORTS],
    mnd_wack_if.src        port_wack [NUM_PORTS],
    mnd_mem_if.master      mem,
    mnd_cfg_if.unit        cfg,
    mnd_evt_if.slice       evt,
    mnd_maint_if.walker    maint
);

  // ==========================================================================
  // Reset copies
  // ==========================================================================
  // Second stage of the reset tree: one copy for each large unit and rst_n
  // for the rest of the slice.
  localparam int unsigned RESET_COPIES = 7;

  logic [RESET_COPIES-1:0] rst_copy_n;
  logic                    rst_n;
  logic                    rst_sched_n;
  logic                    rst_pipe_n;
  logic                    rst_array_n;
  logic                    rst_mshr_n;
  logic                    rst_writeback_n;
  logic                    rst_rsp_n;

  mnd_reset_stage #(
      .COPIES(RESET_COPIES)
  ) u_reset (
      .clk     (clk),
      .rst_in_n(rst_top_n),
      .rst_n   (rst_copy_n)
  );

  assign {rst_n, rst_sched_n, rst_pipe_n, rst_array_n, rst_mshr_n, rst_writeback_n, rst_rsp_n} =
      rst_copy_n;

  // ==========================================================================
  // Internal channels
  // ==========================================================================
  mnd_sched_pipe_if sched_pipe ();
  mnd_mshr_if mshr ();
  mnd_darray_if darray ();
  mnd_rsp_credit_if rsp_credit ();
  mnd_rdata_if hit_rdata ();
  mnd_rdata_if miss_rdata ();
  mnd_wack_if wack ();
  mnd_ser_if ser ();
  mnd_inject_if fixup_mshr ();
  mnd_inject_if fixup_darray ();
  mnd_inject_if scrub ();
  mnd_inject_if maint_inject ();
  mnd_inject_if sweep ();
  mnd_walk_if #(.NUM_MSHRS(NUM_MSHRS)) walk ();


  // ==========================================================================
  // Maintenance walker
  // ==========================================================================
  mnd_slice_walker #(
      .NUM_SETS (NUM_SETS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_walker (
      .clk   (clk),
      .rst_n (rst_n),
      .maint (maint),
      .inject(maint_inject),
      .walk  (walk)
  );

  assign walk.mshr_busy = mshr.busy[NUM_MSHRS-1:0];

  // ==========================================================================
  // Scheduler and lookup pipeline
  // ==========================================================================
  mnd_count_evt_t       pipe_count;
  mnd_err_evt_t         pipe_err;
  logic                 init_done;
  logic           [1:0] sched_pf_gen_held;
  logic           [1:0] pipe_pf_gen_held;
  mnd_pf_evt_t          sched_pf_timeout;
  mnd_pf_evt_t          pipe_pf_evt;

  mnd_slice_sched #(
      .NUM_PORTS(NUM_PORTS)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_sched_n),
      .slice_req   (slice_req),
      .fixup_mshr  (fixup_mshr),
      .fixup_darray(fixup_darray),
      .scrub       (scrub),
      .maint       (maint_inject),
      .sweep       (sweep),
      .rsp_credit  (rsp_credit),
      .pipe        (sched_pipe),
      .pf_gen_held (sched_pf_gen_held),
      .pf_timeout  (sched_pf_timeout)
  );

  mnd_lookup_pipe #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_pipe (
      .clk        (clk),
      .rst_n      (rst_pipe_n),
      .sched      (sched_pipe),
      .mshr       (mshr),
      .darray     (darray),
      .wack       (wack),
      .rsp_credit (rsp_credit),
      .ser        (ser),
      .cfg        (cfg),
      .walk       (walk),
      .count_evt  (pipe_count),
      .err_evt    (pipe_err),
      .init_done  (init_done),
      .pf_gen_held(pipe_pf_gen_held),
      .pf_evt     (pipe_pf_evt)
  );

  // ==========================================================================
  // Aging sweep
  // ==========================================================================
  logic sweep_visited;

  assign sweep_visited = ser.valid & (ser.rec.op == OP_SWEEP);

  mnd_stash_sweep #(
      .NUM_SETS(NUM_SETS)
  ) u_sweep (
      .clk        (clk),
      .rst_n      (rst_n),
      .epoch_pulse(cfg.epoch_pulse),
      .inject     (sweep),
      .visited    (sweep_visited)
  );

  // ==========================================================================
  // Data array
  // ==========================================================================
  mnd_err_evt_t [1:0] array_err;

  mnd_data_array #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_array (
      .clk    (clk),
      .rst_n  (rst_array_n),
      .darray (darray),
      .rdata  (hit_rdata),
      .scrub  (scrub),
      .fixup  (fixup_darray),
      .err_evt(array_err)
  );

  // ==========================================================================
  // Miss path
  // ==========================================================================
  logic                                               line_poisoned;
  logic                                               poison_full;
  mnd_err_evt_t                                       mshr_err;
  mnd_err_evt_t                                       mshr_buffer_err;
  mnd_err_evt_t                                       write_err;
  mnd_err_evt_t                                       written_data_err;
  mnd_err_evt_t                                       poison_err;
  logic                                               poison_clear_valid;
  logic         [   LINE_ADDR_W-1:0]                  poison_clear_line;
  logic         [POISON_ENTRIES-1:0]                  poison_valid;
  logic         [POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] poison_line;

  mnd_miss_wb_if #(.NUM_MSHRS(NUM_MSHRS)) miss_wb ();

  mnd_mshr_file #(
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PORTS(NUM_PORTS)
  ) u_mshr (
      .clk          (clk),
      .rst_n        (rst_mshr_n),
      .mshr         (mshr),
      .darray       (darray),
      .inject       (fixup_mshr),
      .rdata        (miss_rdata),
      .line_poisoned(line_poisoned),
      .wb           (miss_wb),
      .err          (mshr_err),
      .buffer_err   (mshr_buffer_err)
  );

  // A whole-line write serialized in S5 clears its line from the poison
  // table, whether it hits, allocates, merges or bypasses.
  assign poison_clear_valid = (darray.hit_valid & darray.hit.write & (&darray.hit.wdata.be)) |
      (mshr.cmd_valid & mshr.cmd.req.write & mshr.cmd.req.full &
       ((mshr.cmd.cmd == MSHR_BYPASS_WRITE) | (mshr.cmd.cmd == MSHR_MERGE)));
  assign poison_clear_line = darray.hit_valid ? darray.hit.line : mshr.cmd.line;

  mnd_writeback #(
      .NUM_MSHRS  (NUM_MSHRS),
      .SLICE_INDEX(SLICE_INDEX)
  ) u_writeback (
      .clk               (clk),
      .rst_n             (rst_writeback_n),
      .mem               (mem),
      .darray            (darray),
      .s4_line           (mshr.s4_line),
      .s4_poisoned       (line_poisoned),
      .poison_clear_valid(poison_clear_valid),
      .poison_clear_line (poison_clear_line),
      .poison_full       (poison_full),
      .poison_valid      (poison_valid),
      .poison_line       (poison_line),
      .wb                (miss_wb),
      .walk_snapshot     (walk.write_snapshot),
      .walk_pending      (walk.write_pending),
      .write_err         (write_err),
      .data_err          (written_data_err),
      .poison_err        (poison_err)
  );

  // ==========================================================================
  // Response queues
  // ==========================================================================
  mnd_slice_rsp #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rsp (
      .clk       (clk),
      .rst_n     (rst_rsp_n),
      .credit    (rsp_credit),
      .hit_rdata (hit_rdata),
      .miss_rdata(miss_rdata),
      .wack_in   (wack),
      .port_rdata(port_rdata),
      .port_wack (port_wack)
  );

  // ==========================================================================
  // Events
  // ==========================================================================
  // Every unit reports on records of its own, so no event waits or is lost.
  // The merge counts all of a cycle's events and passes the first to the log.
  mnd_err_evt_t [ERR_SOURCES-1:0] err_in;

  assign err_in[0] = pipe_err;
  assign err_in[1] = array_err[0];
  assign err_in[2] = array_err[1];
  assign err_in[3] = mshr_err;
  assign err_in[4] = write_err;
  assign err_in[5] = written_data_err;
  assign err_in[6] = poison_err;
  assign err_in[7] = mshr_buffer_err;

  mnd_err_merge #(
      .SOURCES(ERR_SOURCES)
  ) u_err_merge (
      .clk   (clk),
      .rst_n (rst_n),
      .err_in(err_in),
      .err   (evt.err),
      .sum   (evt.err_sum)
  );

  // Prefetch generations held in the FIFO and the pipeline, registered so that
  // every unit's flags show the same previous cycle
  logic [1:0] pf_gen_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_gen_busy_q <= '0;
    end else begin
      pf_gen_busy_q <= sched_pf_gen_held | pipe_pf_gen_held;
    end
  end

  assign evt.pf           = pipe_pf_evt;
  assign evt.pf_timeout   = sched_pf_timeout;
  assign evt.pf_gen_busy  = pf_gen_busy_q;
  assign evt.count        = pipe_count;
  assign evt.init_done    = init_done;
  assign evt.poison_full  = poison_full;
  assign evt.poison_valid = poison_valid;
  assign evt.poison_line  = poison_line;

endmodule
