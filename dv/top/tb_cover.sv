// ============================================================================
// tb_cover.sv : cover points of the top-level test plan
// ============================================================================

module tb_cover
  import mnd_pkg::*;
  import mnd_tb_pkg::*;
#(
    parameter int NUM_PORTS     = DEF_PORTS,
    parameter int NUM_SLICES    = DEF_SLICES,
    parameter int NUM_MEM_PORTS = DEF_MEM_PORTS
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic         [NUM_PORTS-1:0]        arvalid,
    input logic         [NUM_PORTS-1:0]        arready,
    input logic         [NUM_PORTS-1:0][1:0]   arburst,
    input logic         [NUM_PORTS-1:0]        awvalid,
    input logic         [NUM_PORTS-1:0]        awready,
    input logic         [NUM_PORTS-1:0][1:0]   awburst,
    input logic         [NUM_PORTS-1:0]        rvalid,
    input logic         [NUM_PORTS-1:0]        rready,
    input logic         [NUM_PORTS-1:0][1:0]   rresp,
    input logic                                apb_write,
    input logic         [APB_ADDR_W-1:0]       paddr,
    input logic         [APB_DATA_W-1:0]       pwdata,
    input logic                                ser_valid     [NUM_SLICES],
    input mnd_ser_t                            ser_rec       [NUM_SLICES],
    input logic                                request_valid [NUM_SLICES],
    input mnd_req_t                            request       [NUM_SLICES],
    input logic                                decide_valid  [NUM_SLICES],
    input logic                                decide_replay [NUM_SLICES],
    input logic                                decide_park   [NUM_SLICES],
    input logic                                decide_mshr   [NUM_SLICES],
    input mnd_count_evt_t                      count_event   [NUM_SLICES],
    input mnd_err_evt_t                        error_event   [NUM_SLICES],
    input mnd_err_sum_t                        error_summary [NUM_SLICES],
    input mnd_pf_evt_t                         pf_event      [NUM_SLICES],
    input mnd_pf_evt_t                         pf_timeout    [NUM_SLICES],
    input mnd_pf_evt_t                         router_drop   [NUM_PORTS],
    input int                                  r_injected    [NUM_MEM_PORTS],
    input int                                  b_injected    [NUM_MEM_PORTS],
    input logic                                mem_resp      [NUM_MEM_PORTS]
);

  // ==========================================================================
  // Requester ports
  // ==========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : port_gen
    covergroup cg_read_burst;
      option.per_instance = 0;
      burst: coverpoint arburst[p] {
        bins fixed = {BURST_FIXED};
        bins incr = {BURST_INCR};
        bins wrap = {BURST_WRAP};
      }
    endgroup

    covergroup cg_write_burst;
      option.per_instance = 0;
      burst: coverpoint awburst[p] {
        bins fixed = {BURST_FIXED};
        bins incr = {BURST_INCR};
        bins wrap = {BURST_WRAP};
      }
    endgroup

    covergroup cg_read_resp;
      option.per_instance = 0;
      resp: coverpoint rresp[p] {
        bins okay = {RESP_OKAY};
        bins slverr = {RESP_SLVERR};
        bins decerr = {RESP_DECERR};
      }
    endgroup

    cg_read_burst  read_burst_cg = new();
    cg_write_burst write_burst_cg = new();
    cg_read_resp   read_resp_cg = new();

    // Each covergroup is sampled from an always block, which reads its
    // condition and values at the edge where the monitors read them. With a
    // clocking event on the covergroup, the Verilator build missed one-cycle
    // events such as the error log records.
    always @(posedge clk) begin
      if (rst_n && arvalid[p] && arready[p]) read_burst_cg.sample();
      if (rst_n && awvalid[p] && awready[p]) write_burst_cg.sample();
      if (rst_n && rvalid[p] && rready[p]) read_resp_cg.sample();
    end
  end

  // ==========================================================================
  // Slices
  // ==========================================================================

  for (genvar s = 0; s < NUM_SLICES; s++) begin : slice_gen
    covergroup cg_request;
      option.per_instance = 0;
      lat_class: coverpoint request[s].stamp.cfg.lat_class {
        bins critical = {CLASS_CRIT};
        bins real_time = {CLASS_RT};
        bins bulk = {CLASS_BULK};
      }
      write: coverpoint request[s].write {bins read = {1'b0}; bins write = {1'b1};}
      class_by_write: cross lat_class, write;
    endgroup

    covergroup cg_stash;
      option.per_instance = 0;
      readers: coverpoint request[s].readers {
        bins unprotected = {0};
        bins readers[] = {[1 : 3]};
      }
    endgroup

    covergroup cg_outcome;
      option.per_instance = 0;
      op: coverpoint ser_rec[s].op {
        bins read = {OP_READ};
        bins write = {OP_WRITE};
        bins fixup = {OP_FIXUP};
        bins maint = {OP_MAINT};
        bins prefetch = {OP_PREFETCH};
      }
      outcome: coverpoint ser_rec[s].outcome iff (ser_rec[s].op inside {OP_READ, OP_WRITE}) {
        bins hit = {SER_HIT};
        bins miss_alloc = {SER_MISS_ALLOC};
        bins miss_merge = {SER_MISS_MERGE};
        bins bypass = {SER_BYPASS};
        bins poisoned = {SER_POISONED};
      }
      prefetch: coverpoint ser_rec[s].outcome iff (ser_rec[s].op == OP_PREFETCH) {
        bins miss_alloc = {SER_MISS_ALLOC};
        bins other = {SER_OTHER};
      }
      stash: coverpoint ser_rec[s].outcome iff (ser_rec[s].stash) {
        bins hit = {SER_HIT};
        bins miss_alloc = {SER_MISS_ALLOC};
        bins miss_merge = {SER_MISS_MERGE};
        bins bypass = {SER_BYPASS};
      }
    endgroup

    covergroup cg_decide;
      option.per_instance = 0;
      decision: coverpoint {decide_replay[s], decide_park[s], decide_mshr[s]} {
        bins replay = {3'b100};
        bins park = {3'b010};
        bins park_mshr = {3'b011};
      }
    endgroup

    // Several error kinds of one slice can arrive in one cycle, such as
    // DATA_UNCORR_DIRTY with POISON_ENTER or POISON_FULL, and the log record
    // carries only one of them. The error point is therefore sampled once
    // for each kind in the cycle's summary.
    mnd_err_e error_kind;
    logic     error_seen;
    logic     count_seen;

    covergroup cg_event;
      option.per_instance = 0;
      error: coverpoint error_kind iff (error_seen) {
        bins data_corr = {ERR_DATA_CORR};
        bins tag_corr = {ERR_TAG_CORR};
        bins data_uncorr_clean = {ERR_DATA_UNCORR_CLEAN};
        bins data_uncorr_dirty = {ERR_DATA_UNCORR_DIRTY};
        bins tag_uncorr = {ERR_TAG_UNCORR};
        bins poison_enter = {ERR_POISON_ENTER};
        bins poison_full = {ERR_POISON_FULL};
        bins fill_resp = {ERR_FILL_RESP};
        bins wb_resp = {ERR_WB_RESP};
        bins merge_lost = {ERR_MERGE_LOST};
      }
      prot_overflow: coverpoint count_event[s].prot_overflow iff (count_seen) {
        bins seen = {1'b1};
      }
    endgroup

    cg_request request_cg = new();
    cg_stash   stash_cg = new();
    cg_outcome outcome_cg = new();
    cg_decide  decide_cg = new();
    cg_event   event_cg = new();

    always @(posedge clk) begin
      if (rst_n && request_valid[s]) request_cg.sample();
      if (rst_n && request_valid[s] && request[s].stash) stash_cg.sample();
      if (rst_n && ser_valid[s]) outcome_cg.sample();
      if (rst_n && decide_valid[s]) decide_cg.sample();
    end

    always @(posedge clk) begin
      if (rst_n) begin
        error_seen = 1'b0;
        count_seen = count_event[s].valid;
        if (count_seen) event_cg.sample();
        count_seen = 1'b0;
        for (int k = 0; k < ERR_KINDS; k++) begin
          if (error_summary[s].kinds[k]) begin
            error_kind = mnd_err_e'(k);
            error_seen = 1'b1;
            event_cg.sample();
          end
        end
        error_seen = 1'b0;
      end
    end

    // The summary holds the kind of the log record
    always @(posedge clk) begin
      if (rst_n && error_event[s].valid && !error_summary[s].kinds[error_event[s].kind]) begin
        $error("slice %0d: error record of kind %0d missing from the summary kinds %04h", s,
               error_event[s].kind, error_summary[s].kinds);
      end
      if (rst_n && error_summary[s].kinds != '0 && !error_event[s].valid) begin
        $error("slice %0d: summary kinds %04h without an error record", s,
               error_summary[s].kinds);
      end
    end

    // Outcomes, drop reasons and useful events of the prefetches, from S5
    // and from the prefetch FIFO's time-out
    mnd_pf_evt_t pf_seen;

    covergroup cg_prefetch;
      option.per_instance = 0;
      kind: coverpoint pf_seen.kind {
        bins present = {PF_EVT_PRESENT};
        bins filled = {PF_EVT_FILLED};
        bins dropped = {PF_EVT_DROPPED};
        bins useful_hit = {PF_EVT_USEFUL_HIT};
        bins useful_merge = {PF_EVT_USEFUL_MERGE};
      }
      reason: coverpoint pf_seen.reason iff (pf_seen.kind == PF_EVT_DROPPED) {
        bins timeout = {PF_DROP_TIMEOUT};
        bins poison = {PF_DROP_POISON};
        bins no_alloc = {PF_DROP_NO_ALLOC};
        bins no_victim = {PF_DROP_NO_VICTIM};
        bins mshr_free = {PF_DROP_MSHR_FREE};
        bins mshr_waiter = {PF_DROP_MSHR_WAITER};
        bins slice_cap = {PF_DROP_SLICE_CAP};
        bins part_cap = {PF_DROP_PART_CAP};
      }
    endgroup

    cg_prefetch prefetch_cg = new();

    always @(posedge clk) begin
      if (rst_n && pf_event[s].valid === 1'b1) begin
        pf_seen = pf_event[s];
        prefetch_cg.sample();
      end
      if (rst_n && pf_timeout[s].valid === 1'b1) begin
        pf_seen = pf_timeout[s];
        prefetch_cg.sample();
      end
    end

    // Each source reports only its own events
    always @(posedge clk) begin
      if (rst_n && pf_event[s].valid === 1'b1 && (pf_event[s].kind == PF_EVT_ISSUED ||
          (pf_event[s].kind == PF_EVT_DROPPED && pf_event[s].reason inside
          {PF_DROP_NONE, PF_DROP_REGION, PF_DROP_TIMEOUT}))) begin
        $error("slice %0d: S5 prefetch event of kind %0d reason %0d", s, pf_event[s].kind,
               pf_event[s].reason);
      end
      if (rst_n && pf_timeout[s].valid === 1'b1 && (pf_timeout[s].kind != PF_EVT_DROPPED ||
          pf_timeout[s].reason != PF_DROP_TIMEOUT)) begin
        $error("slice %0d: prefetch FIFO event of kind %0d reason %0d", s, pf_timeout[s].kind,
               pf_timeout[s].reason);
      end
    end
  end

  // ==========================================================================
  // Prefetches dropped by the router
  // ==========================================================================

  mnd_pf_drop_e router_reason;

  covergroup cg_router_drop;
    option.per_instance = 0;
    reason: coverpoint router_reason {
      bins region = {PF_DROP_REGION};
      bins timeout = {PF_DROP_TIMEOUT};
    }
  endgroup

  cg_router_drop router_drop_cg = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (router_drop[p].valid === 1'b1) begin
          router_reason = router_drop[p].reason;
          router_drop_cg.sample();
          if (router_drop[p].kind != PF_EVT_DROPPED ||
              !(router_drop[p].reason inside {PF_DROP_REGION, PF_DROP_TIMEOUT})) begin
            $error("port %0d: router prefetch drop of kind %0d reason %0d", p,
                   router_drop[p].kind, router_drop[p].reason);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Responses injected by the memory models
  // ==========================================================================

  // Each kind of spoiled or made-up memory response, sampled at its last
  // handshake with the block, and the MEM_RESP reports of the memory ports
  int inject_kind;
  bit mem_resp_seen;

  covergroup cg_mem_inject;
    option.per_instance = 0;
    kind: coverpoint inject_kind {
      bins stray_read = {INJECT_STRAY_READ};
      bins stray_write = {INJECT_STRAY_WRITE};
      bins repeat_write = {INJECT_REPEAT_WRITE};
      bins extra_beat = {INJECT_EXTRA_BEAT};
      bins early_last = {INJECT_EARLY_LAST};
      bins missing_last = {INJECT_MISSING_LAST};
      bins wrong_id = {INJECT_WRONG_ID};
    }
  endgroup

  covergroup cg_mem_resp;
    option.per_instance = 0;
    reported: coverpoint mem_resp_seen {bins seen = {1'b1};}
  endgroup

  cg_mem_inject mem_inject_cg = new();
  cg_mem_resp   mem_resp_cg = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        if (r_injected[m] >= 0) begin
          inject_kind = r_injected[m];
          mem_inject_cg.sample();
        end
        if (b_injected[m] >= 0) begin
          inject_kind = b_injected[m];
          mem_inject_cg.sample();
        end
      end
      mem_resp_seen = 1'b0;
      for (int m = 0; m < NUM_MEM_PORTS; m++) if (mem_resp[m] === 1'b1) mem_resp_seen = 1'b1;
      if (mem_resp_seen) mem_resp_cg.sample();
    end
  end

  // ==========================================================================
  // Maintenance operations started over APB
  // ==========================================================================

  import mnd_regs_pkg::*;

  function automatic int unsigned field(string name);
    int known;
    int unsigned value = mnd_reg_value(name, known);
    if (known == 0) $fatal(1, "register header has no %s", name);
    return value;
  endfunction

  logic                       maint_start;
  logic [1:0]                 maint_op;
  logic [1:0]                 maint_kind;
  int unsigned                maint_ctrl_addr;
  int unsigned                maint_start_bit;
  int unsigned                maint_op_shift;
  int unsigned                maint_kind_shift;

  initial begin
    maint_ctrl_addr  = field("MND_MAINT_CTRL");
    maint_start_bit  = field("MND_MAINT_CTRL_START");
    maint_op_shift   = field("MND_MAINT_CTRL_OP_SHIFT");
    maint_kind_shift = field("MND_MAINT_CTRL_KIND_SHIFT");
  end

  always_comb begin
    maint_start = apb_write && (int'(paddr) == maint_ctrl_addr) && ((pwdata & maint_start_bit) != 0);
    maint_op    = 2'(pwdata >> maint_op_shift);
    maint_kind  = 2'(pwdata >> maint_kind_shift);
  end

  covergroup cg_maint;
    option.per_instance = 0;
    op: coverpoint maint_op {
      bins clean = {MAINT_CLEAN};
      bins invalidate = {MAINT_INVALIDATE};
      bins clean_inv = {MAINT_CLEAN_INV};
    }
    kind: coverpoint maint_kind {
      bins range = {MAINT_BY_RANGE};
      bins part = {MAINT_BY_PART};
      bins set_way = {MAINT_BY_SET_WAY};
    }
    op_by_kind: cross op, kind;
  endgroup

  cg_maint maint_cg = new();

  always @(posedge clk) begin
    if (rst_n && maint_start) maint_cg.sample();
  end

endmodule
