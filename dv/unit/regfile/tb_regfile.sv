// ============================================================================
// tb_regfile.sv : register file testbench against a specification model
// ============================================================================

module tb_regfile
  import mnd_pkg::*;
  import mnd_tb_pkg::*;
#(
    parameter int unsigned NUM_PORTS     = DEF_PORTS,
    parameter int unsigned NUM_SLICES    = DEF_SLICES,
    parameter int unsigned NUM_MEM_PORTS = DEF_MEM_PORTS,
    parameter int unsigned NUM_SETS      = DEF_SETS,
    parameter int unsigned NUM_WAYS      = DEF_WAYS,
    parameter int unsigned NUM_MSHRS     = DEF_MSHRS
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned SLICE_BITS = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 0;
  localparam logic [SLICE_W-1:0] SLICE_FIELD = SLICE_W'((1 << SLICE_BITS) - 1);

  localparam int unsigned COUNTERS = 6;
  localparam int unsigned COUNT_HIT = 0;
  localparam int unsigned COUNT_MISS = 1;
  localparam int unsigned COUNT_BYPASS = 2;
  localparam int unsigned COUNT_PROT_OVERFLOW = 3;
  localparam int unsigned COUNT_ERR_CORR = 4;
  localparam int unsigned COUNT_ERR_UNCORR = 5;

  localparam int unsigned PF_COUNTERS = 5;
  localparam int unsigned PF_ISSUED = 0;
  localparam int unsigned PF_PRESENT = 1;
  localparam int unsigned PF_FILLED = 2;
  localparam int unsigned PF_DROPPED = 3;
  localparam int unsigned PF_USEFUL = 4;

  // Prefetch flights: cycles held in the port queue, the router and a slice
  localparam int unsigned FLIGHT_QUEUE_MAX = 3;
  localparam int unsigned FLIGHT_ROUTER_MAX = 3;
  localparam int unsigned FLIGHT_SLICE_MAX = 12;

  // Address fields that the header gives only as register offsets
  localparam logic [31:0] ADDR_LO_MASK = 32'hFFFF_FFC0;
  localparam logic [31:0] ADDR_HI_MASK = 32'h0000_00FF;
  localparam logic [31:0] WAY_MASK_MASK = 32'h0000_FFFF;
  localparam logic [31:0] EPOCH_PARTITIONS = 32'h0000_00FF;

  // Latency allowances. The specification fixes when a write takes effect,
  // not how many cycles a status input or an output takes, so outputs may lag
  // the model by these counts and reads of input-fed fields are compared once
  // the inputs have been still for QUIET_CYCLES.
  localparam int unsigned QUIET_CYCLES = 4;
  localparam int unsigned OUTPUT_TOLERANCE = 2;
  localparam int unsigned HOLD_TOLERANCE = 2;
  localparam int unsigned GEN_TOLERANCE = 3;
  localparam int unsigned ADVANCE_DEADLINE = 3;
  localparam int unsigned TIMER_WRITE_SLACK = 2;
  localparam int unsigned START_DEADLINE = 3;
  localparam int unsigned CLEAN_DEADLINE = 4;
  localparam int unsigned RECLAIM_DEADLINE = 8;
  localparam int unsigned WAIT_LIMIT = 4000;

  localparam longint unsigned WATCHDOG_BASE = 3_000_000;
  localparam longint unsigned COUNT_TARGET = 64'hFFFF_FFF8;
  localparam int unsigned PRELOAD_CYCLES = 16;

  typedef enum int {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_BUILD,
    REG_GEOMETRY,
    REG_STATUS,
    REG_CTRL,
    REG_EPOCH_ADVANCE,
    REG_COMMIT,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_MAINT_CTRL,
    REG_MAINT_BASE_LO,
    REG_MAINT_BASE_HI,
    REG_MAINT_LIMIT_LO,
    REG_MAINT_LIMIT_HI,
    REG_MAINT_SEL,
    REG_REMAP_CTRL,
    REG_PF_DISABLE,
    REG_ERRLOG_STATUS,
    REG_ERRLOG_ADDR_LO,
    REG_ERRLOG_ADDR_HI,
    REG_WAY_MASK,
    REG_POLICY,
    REG_EPOCH_TIMER,
    REG_ACTIVE_WAY_MASK,
    REG_ACTIVE_POLICY,
    REG_EPOCH,
    REG_PREFETCH,
    REG_ACTIVE_PREFETCH,
    REG_QOS_MAP,
    REG_REGION_START,
    REG_REGION_LIMIT,
    REG_REGION_CTRL,
    REG_REGION_ACTIVE_CTRL,
    REG_COUNTER,
    REG_PF_COUNTER,
    REG_POISON_LO,
    REG_POISON_HI
  } register_kind_e;

  typedef struct {
    register_kind_e kind;
    int unsigned    index;
    int unsigned    item;
  } register_t;

  typedef enum int {
    CHECK_PARTITION,
    CHECK_PART_EN,
    CHECK_QOS,
    CHECK_REGION,
    CHECK_ACCEPT,
    CHECK_IRQ,
    CHECK_PREFETCH,
    CHECK_PF_DISABLE,
    CHECK_KINDS
  } output_check_e;

  // ==========================================================================
  // Register header
  // ==========================================================================

  import mnd_regs_pkg::*;

  int unsigned header_cache[string];

  // The lookup, the counter offsets and the decode take the cache as an
  // argument and read no other module variable, so Verilator keeps them out
  // of line instead of copying them into every task that waits.
  function automatic int unsigned header_value(ref int unsigned cache[string], input string name);
    /*verilator no_inline_task*/
    int known;
    if (!cache.exists(name)) begin
      cache[name] = mnd_reg_value(name, known);
      if (known == 0) $fatal(1, "register header has no %s", name);
    end
    return cache[name];
  endfunction

  function automatic int unsigned h(string name);
    return header_value(header_cache, name);
  endfunction

  function automatic int unsigned counter_offset_in(ref int unsigned cache[string],
                                                    input int unsigned counter);
    /*verilator no_inline_task*/
    case (counter)
      COUNT_HIT: return header_value(cache, "MND_CNT_HIT");
      COUNT_MISS: return header_value(cache, "MND_CNT_MISS");
      COUNT_BYPASS: return header_value(cache, "MND_CNT_BYPASS");
      COUNT_PROT_OVERFLOW: return header_value(cache, "MND_CNT_PROT_OVERFLOW");
      COUNT_ERR_CORR: return header_value(cache, "MND_CNT_ERR_CORR");
      default: return header_value(cache, "MND_CNT_ERR_UNCORR");
    endcase
  endfunction

  function automatic int unsigned counter_offset(int unsigned counter);
    return counter_offset_in(header_cache, counter);
  endfunction

  function automatic int unsigned pf_counter_offset_in(ref int unsigned cache[string],
                                                       input int unsigned counter);
    /*verilator no_inline_task*/
    case (counter)
      PF_ISSUED: return header_value(cache, "MND_PF_CNT_ISSUED");
      PF_PRESENT: return header_value(cache, "MND_PF_CNT_PRESENT");
      PF_FILLED: return header_value(cache, "MND_PF_CNT_FILLED");
      PF_DROPPED: return header_value(cache, "MND_PF_CNT_DROPPED");
      default: return header_value(cache, "MND_PF_CNT_USEFUL");
    endcase
  endfunction

  // The header gives the prefetch counter address only as a C macro
  function automatic int unsigned pf_counter_reg(int unsigned part, int unsigned counter);
    return h("MND_PF_CNT_BASE") + part * h("MND_PF_CNT_STRIDE") +
        pf_counter_offset_in(header_cache, counter);
  endfunction

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic clk;
  logic agent_clk;
  logic fast_mode;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Testbench processes run on a copy of the clock that stops while the
  // saturation step counts in bulk, because every clocked process costs
  // simulation time on each edge. fast_mode changes only while clk is low.
  assign agent_clk = clk && !fast_mode;

  initial begin
    #(WATCHDOG_BASE * 10);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_BASE);
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic           [   APB_ADDR_W-1:0]                                      paddr;
  logic                                                                    psel;
  logic                                                                    penable;
  logic                                                                    pwrite;
  logic           [   APB_DATA_W-1:0]                                      pwdata;
  logic           [              3:0]                                      pstrb;
  logic           [              2:0]                                      pprot;
  logic           [   APB_DATA_W-1:0]                                      prdata;
  logic                                                                    pready;
  logic                                                                    pslverr;

  mnd_count_evt_t [   NUM_SLICES-1:0]                                      count_evt;
  mnd_err_evt_t   [   NUM_SLICES-1:0]                                      err_evt;
  mnd_err_sum_t   [   NUM_SLICES-1:0]                                      err_sum;
  logic           [   NUM_SLICES-1:0]                                      slice_init_done;
  logic           [   NUM_SLICES-1:0]                                      slice_poison_full;
  logic           [   NUM_SLICES-1:0][POISON_ENTRIES-1:0]                  poison_valid;
  logic           [   NUM_SLICES-1:0][POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] poison_line;
  logic           [    NUM_PORTS-1:0]                                      old_gen_busy;
  mnd_mem_err_t   [NUM_MEM_PORTS-1:0]                                      mem_err;

  logic           [    NUM_PORTS-1:0][               1:0]                  port_pf_gen_busy;
  logic           [              1:0]                                      router_pf_gen_busy;
  logic           [   NUM_SLICES-1:0][               1:0]                  slice_pf_gen_busy;
  mnd_pf_evt_t    [    NUM_PORTS-1:0]                                      router_pf_issue;
  mnd_pf_evt_t    [    NUM_PORTS-1:0]                                      router_pf_drop;
  mnd_pf_evt_t    [   NUM_SLICES-1:0]                                      slice_pf;
  mnd_pf_evt_t    [   NUM_SLICES-1:0]                                      slice_pf_timeout;

  logic                                                                    maint_start;
  mnd_maint_cmd_t                                                          maint_cmd;
  logic           [      SLICE_W-1:0]                                      maint_slice;
  logic                                                                    maint_busy;
  logic                                                                    maint_done;

  logic                                                                    remap_clean_start;
  logic           [    ADDR_W-12-1:0]                                      remap_old_base;
  logic           [    ADDR_W-12-1:0]                                      remap_old_limit;
  logic                                                                    remap_old_enable;
  logic           [    ADDR_W-12-1:0]                                      remap_new_base;
  logic           [    ADDR_W-12-1:0]                                      remap_new_limit;
  logic                                                                    remap_new_enable;
  logic                                                                    remap_clean_done;
  logic                                                                    irq;

  mnd_cfg_if cfg_bus ();

  mnd_regfile #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_SLICES   (NUM_SLICES),
      .NUM_MEM_PORTS(NUM_MEM_PORTS),
      .NUM_SETS     (NUM_SETS),
      .NUM_WAYS     (NUM_WAYS),
      .NUM_MSHRS    (NUM_MSHRS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .cfg               (cfg_bus.regfile),
      .count_evt         (count_evt),
      .err_evt           (err_evt),
      .err_sum           (err_sum),
      .slice_init_done   (slice_init_done),
      .slice_poison_full (slice_poison_full),
      .poison_valid      (poison_valid),
      .poison_line       (poison_line),
      .mem_err           (mem_err),
      .old_gen_busy      (old_gen_busy),
      .port_pf_gen_busy  (port_pf_gen_busy),
      .router_pf_gen_busy(router_pf_gen_busy),
      .slice_pf_gen_busy (slice_pf_gen_busy),
      .router_pf_issue   (router_pf_issue),
      .router_pf_drop    (router_pf_drop),
      .slice_pf          (slice_pf),
      .slice_pf_timeout  (slice_pf_timeout),
      .maint_start       (maint_start),
      .maint_cmd         (maint_cmd),
      .maint_slice       (maint_slice),
      .maint_busy        (maint_busy),
      .maint_done        (maint_done),
      .remap_clean_start (remap_clean_start),
      .remap_old_base    (remap_old_base),
      .remap_old_limit   (remap_old_limit),
      .remap_old_enable  (remap_old_enable),
      .remap_new_base    (remap_new_base),
      .remap_new_limit   (remap_new_limit),
      .remap_new_enable  (remap_new_enable),
      .remap_clean_done  (remap_clean_done),
      .irq               (irq)
  );

  mnd_apb_master_bfm u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // ==========================================================================
  // Slice event sources
  // ==========================================================================

  // Manual events come from the test steps, random ones from the generator
  // below, which also supplies the noise driven while rst_n is low.
  mnd_count_evt_t [   NUM_SLICES-1:0]      count_manual;
  mnd_err_evt_t   [   NUM_SLICES-1:0]      err_manual;
  mnd_count_evt_t [   NUM_SLICES-1:0]      count_random;
  mnd_err_evt_t   [   NUM_SLICES-1:0]      err_random;
  mnd_mem_err_t   [NUM_MEM_PORTS-1:0]      mem_err_manual;
  mnd_mem_err_t   [NUM_MEM_PORTS-1:0]      mem_err_random;
  logic                                    random_events;
  int unsigned                             random_error_percent;
  logic                                    reset_noise;
  logic           [    NUM_PORTS-1:0]      noise_busy;
  logic           [    NUM_PORTS-1:0][1:0] noise_pf_port;
  logic           [              1:0]      noise_pf_router;
  logic           [   NUM_SLICES-1:0][1:0] noise_pf_slice;
  logic                                    noise_maint_busy;
  logic                                    noise_maint_done;
  logic                                    noise_clean_done;

  // Each slice reports up to ERR_SOURCES records a cycle. Source 0 is the
  // one the steps drive; the others stay idle unless a step or the random
  // generator fills them.
  mnd_err_evt_t                            err_extra_manual     [NUM_SLICES][ERR_SOURCES-1];
  mnd_err_evt_t                            err_extra_random     [NUM_SLICES][ERR_SOURCES-1];
  mnd_err_evt_t                            err_source           [NUM_SLICES][  ERR_SOURCES];

  // Prefetch counter events, from the router per port and from the slices
  mnd_pf_evt_t    [    NUM_PORTS-1:0]      pf_issue_manual;
  mnd_pf_evt_t    [    NUM_PORTS-1:0]      pf_drop_manual;
  mnd_pf_evt_t    [   NUM_SLICES-1:0]      pf_slice_manual;
  mnd_pf_evt_t    [   NUM_SLICES-1:0]      pf_timeout_manual;
  mnd_pf_evt_t    [    NUM_PORTS-1:0]      pf_issue_random;
  mnd_pf_evt_t    [    NUM_PORTS-1:0]      pf_drop_random;
  mnd_pf_evt_t    [   NUM_SLICES-1:0]      pf_slice_random;
  mnd_pf_evt_t    [   NUM_SLICES-1:0]      pf_timeout_random;

  assign count_evt        = random_events ? count_random : count_manual;
  assign mem_err          = random_events ? mem_err_random : mem_err_manual;
  assign router_pf_issue  = random_events ? pf_issue_random : pf_issue_manual;
  assign router_pf_drop   = random_events ? pf_drop_random : pf_drop_manual;
  assign slice_pf         = random_events ? pf_slice_random : pf_slice_manual;
  assign slice_pf_timeout = random_events ? pf_timeout_random : pf_timeout_manual;

  always_comb begin
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      err_source[slice][0] = random_events ? err_random[slice] : err_manual[slice];
      for (int unsigned source = 1; source < ERR_SOURCES; source++) begin
        err_source[slice][source] = random_events ? err_extra_random[slice][source-1] :
            err_extra_manual[slice][source-1];
      end
    end
  end

  // The slice's side of the interface, as the specification states it: the
  // first record for the log, and every record counted by partition and kind
  always_comb begin
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      int unsigned seen;
      err_evt[slice] = '0;
      err_sum[slice] = '0;
      seen           = 0;
      for (int unsigned source = 0; source < ERR_SOURCES; source++) begin
        mnd_err_evt_t record;
        record = err_source[slice][source];
        if (record.valid) begin
          if (seen == 0) err_evt[slice] = record;
          else err_sum[slice].several = 1'b1;
          seen++;
          err_sum[slice].kinds[record.kind] = 1'b1;
          if (record.kind == ERR_DATA_CORR || record.kind == ERR_TAG_CORR) begin
            err_sum[slice].corrected[record.part] += 1'b1;
          end
          if (record.kind == ERR_DATA_UNCORR_CLEAN || record.kind == ERR_DATA_UNCORR_DIRTY ||
              record.kind == ERR_TAG_UNCORR) begin
            err_sum[slice].uncorrectable[record.part] += 1'b1;
          end
        end
      end
    end
  end

  function automatic mnd_count_evt_t random_count();
    mnd_count_evt_t record;
    record.valid         = ($urandom_range(99) < 70);
    record.part          = PART_W'($urandom_range(NUM_PARTS - 1));
    record.hit           = 1'($urandom_range(1));
    record.miss          = 1'($urandom_range(1));
    record.bypass        = 1'($urandom_range(1));
    record.prot_overflow = 1'($urandom_range(1));
    return record;
  endfunction

  function automatic mnd_err_evt_t random_error(int unsigned percent);
    mnd_err_evt_t record;
    record.valid = ($urandom_range(99) < percent);
    record.kind  = mnd_err_e'($urandom_range(ERR_MERGE_LOST, ERR_DATA_CORR));
    record.part  = PART_W'($urandom_range(NUM_PARTS - 1));
    record.line  = {$urandom(), $urandom()};
    record.set   = SET_W'($urandom());
    record.way   = WAY_W'($urandom());
    return record;
  endfunction

  function automatic mnd_pf_evt_t pf_event(bit valid, mnd_pf_evt_e kind, mnd_pf_drop_e reason,
                                           int unsigned part);
    mnd_pf_evt_t record;
    record.valid  = valid;
    record.kind   = kind;
    record.reason = reason;
    record.part   = PART_W'(part);
    return record;
  endfunction

  // A slice reports one outcome or useful event per cycle
  function automatic mnd_pf_evt_t random_slice_pf(int unsigned percent);
    mnd_pf_evt_e  kind;
    mnd_pf_drop_e reason;
    kind = mnd_pf_evt_e'($urandom_range(PF_EVT_USEFUL_MERGE, PF_EVT_PRESENT));
    reason = (kind == PF_EVT_DROPPED) ?
        mnd_pf_drop_e'($urandom_range(PF_DROP_PART_CAP, PF_DROP_POISON)) : PF_DROP_NONE;
    return pf_event($urandom_range(99) < percent, kind, reason, $urandom_range(NUM_PARTS - 1));
  endfunction

  function automatic mnd_mem_err_t random_mem_error(int unsigned percent);
    mnd_mem_err_t record;
    record.valid   = ($urandom_range(99) < percent);
    record.several = 1'($urandom_range(1));
    record.slice   = SLICE_W'($urandom());
    return record;
  endfunction

  always @(posedge agent_clk) begin
    if (random_events || reset_noise) begin
      for (int port = 0; port < NUM_MEM_PORTS; port++) begin
        mem_err_random[port] <= random_mem_error(random_error_percent / 4);
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        pf_issue_random[port] <= pf_event(
            $urandom_range(99) < 60, PF_EVT_ISSUED, PF_DROP_NONE, $urandom_range(NUM_PARTS - 1)
        );
        pf_drop_random[port] <= pf_event(
            $urandom_range(99) < 30, PF_EVT_DROPPED, PF_DROP_REGION, $urandom_range(NUM_PARTS - 1)
        );
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        pf_slice_random[slice] <= random_slice_pf(70);
        pf_timeout_random[slice] <= pf_event(
            $urandom_range(99) < 25, PF_EVT_DROPPED, PF_DROP_TIMEOUT, $urandom_range(NUM_PARTS - 1)
        );
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        count_random[slice] <= random_count();
        err_random[slice]   <= random_error(random_error_percent);
        for (int source = 0; source < ERR_SOURCES - 1; source++) begin
          err_extra_random[slice][source] <= random_error(random_error_percent / 4);
        end
      end
      noise_busy       <= NUM_PORTS'($urandom());
      noise_pf_port    <= (2 * NUM_PORTS)'($urandom());
      noise_pf_router  <= 2'($urandom());
      noise_pf_slice   <= (2 * NUM_SLICES)'($urandom());
      noise_maint_busy <= 1'($urandom_range(1));
      noise_maint_done <= 1'($urandom_range(1));
      noise_clean_done <= 1'($urandom_range(1));
    end
  end

  // ==========================================================================
  // Port adapters: admission generation drain
  // ==========================================================================

  // A loaded port has transactions outstanding under port_gen. When the
  // generation flips they become old, old_gen_busy rises in the same cycle
  // as an adapter would show it, and they drain after drain_length cycles.
  logic        [NUM_PORTS-1:0] port_loaded;
  logic        [NUM_PORTS-1:0] port_gen;
  logic        [NUM_PORTS-1:0] draining;
  int unsigned                 drain_left  [NUM_PORTS];
  int unsigned                 drain_length[NUM_PORTS];
  logic        [NUM_PORTS-1:0] busy_ports;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port_busy
    assign busy_ports[port] = port_loaded[port] && (port_gen[port] != cfg_bus.gen);
  end

  assign old_gen_busy = reset_noise ? noise_busy : busy_ports;

  always @(posedge agent_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n) begin
        port_gen[port]   <= 1'b0;
        draining[port]   <= 1'b0;
        drain_left[port] <= 0;
      end else if (!port_loaded[port]) begin
        port_gen[port] <= cfg_bus.gen;
        draining[port] <= 1'b0;
      end else if (busy_ports[port]) begin
        if (!draining[port]) begin
          draining[port]   <= 1'b1;
          drain_left[port] <= drain_length[port];
        end else if (drain_left[port] == 0) begin
          port_gen[port] <= cfg_bus.gen;
          draining[port] <= 1'b0;
        end else begin
          drain_left[port] <= drain_left[port] - 1;
        end
      end
    end
  end

  // ==========================================================================
  // Prefetch flights: generation flags of the port, router and slices
  // ==========================================================================

  // While pf_load is set, each port stamps a prefetch with probability
  // pf_stamp_percent each cycle. A prefetch stamped in cycle s is held from
  // cycle s + 1, first in its port's queue, then in the router, then in a
  // slice, and leaves S5 after its last held cycle. Each unit's flag shows the
  // generations it held in the previous cycle, as a unit's register would.
  typedef struct {
    logic        gen;
    longint      born;
    int unsigned port;
    int unsigned slice;
    int unsigned queue_cycles;
    int unsigned router_cycles;
    int unsigned slice_cycles;
  } flight_t;

  flight_t                               flights             [$];
  logic                                  pf_load;
  int unsigned                           pf_stamp_percent;
  int unsigned                           pf_longest;
  logic            [ NUM_PORTS-1:0][1:0] flight_port_flags;
  logic            [           1:0]      flight_router_flags;
  logic            [NUM_SLICES-1:0][1:0] flight_slice_flags;
  longint unsigned                       flights_stamped;

  assign port_pf_gen_busy   = reset_noise ? noise_pf_port : flight_port_flags;
  assign router_pf_gen_busy = reset_noise ? noise_pf_router : flight_router_flags;
  assign slice_pf_gen_busy  = reset_noise ? noise_pf_slice : flight_slice_flags;

  function automatic bit flight_held(flight_t flight, longint moment);
    return moment >= flight.born &&
        moment < flight.born + flight.queue_cycles + flight.router_cycles + flight.slice_cycles;
  endfunction

  // Some prefetch stamped under a generation other than current is held in
  // cycle `moment`
  function automatic bit flight_old(longint moment, logic current);
    foreach (flights[index]) begin
      if (flight_held(flights[index], moment) && flights[index].gen != current) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Called at the edge that ends cycle `moment`, after the monitor. The flags
  // returned are those of the units' registers for the next cycle.
  function automatic void flight_step(
      input longint moment, output logic [NUM_PORTS-1:0][1:0] port_flags,
      output logic [1:0] router_flags, output logic [NUM_SLICES-1:0][1:0] slice_flags);
    flight_t flight;
    longint  offset;
    port_flags   = '0;
    router_flags = '0;
    slice_flags  = '0;
    if (!rst_n) begin
      flights.delete();
    end else begin
      foreach (flights[index]) begin
        flight = flights[index];
        if (!flight_held(flight, moment)) continue;
        offset = moment - flight.born;
        if (offset < flight.queue_cycles) begin
          port_flags[flight.port][flight.gen] = 1'b1;
        end else if (offset < flight.queue_cycles + flight.router_cycles) begin
          router_flags[flight.gen] = 1'b1;
        end else begin
          slice_flags[flight.slice][flight.gen] = 1'b1;
        end
      end
      for (int index = flights.size() - 1; index >= 0; index--) begin
        if (!flight_held(flights[index], moment + 1) && flights[index].born <= moment) begin
          flights.delete(index);
        end
      end
      if (pf_load) begin
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          if ($urandom_range(99) < pf_stamp_percent) begin
            flight.gen           = cfg_bus.gen;
            flight.born          = moment + 1;
            flight.port          = port;
            flight.slice         = $urandom_range(NUM_SLICES - 1);
            flight.queue_cycles  = $urandom_range(FLIGHT_QUEUE_MAX, 1);
            flight.router_cycles = $urandom_range(FLIGHT_ROUTER_MAX, 0);
            flight.slice_cycles  = $urandom_range(pf_longest, 0);
            flights.push_back(flight);
            flights_stamped++;
          end
        end
      end
    end
  endfunction

  // ==========================================================================
  // Maintenance engine and remap clean step
  // ==========================================================================

  logic        engine_busy;
  logic        engine_done;
  int unsigned engine_left;
  int unsigned maint_length;
  logic        maint_start_seen;
  logic        clean_running;
  logic        clean_done_pulse;
  int unsigned clean_left;
  int unsigned clean_length;
  logic        clean_start_seen;

  assign maint_busy       = reset_noise ? noise_maint_busy : engine_busy;
  assign maint_done       = reset_noise ? noise_maint_done : engine_done;
  assign remap_clean_done = reset_noise ? noise_clean_done : clean_done_pulse;

  always @(posedge agent_clk) begin
    if (!rst_n) begin
      engine_busy      <= 1'b0;
      engine_done      <= 1'b0;
      engine_left      <= 0;
      maint_start_seen <= 1'b0;
    end else begin
      maint_start_seen <= maint_start;
      if (maint_start && !maint_start_seen && !engine_busy) begin
        engine_busy <= 1'b1;
        engine_left <= maint_length - 1;
        engine_done <= (maint_length == 1);
      end else if (engine_busy) begin
        if (engine_left == 0) begin
          engine_busy <= 1'b0;
          engine_done <= 1'b0;
        end else begin
          engine_left <= engine_left - 1;
          engine_done <= (engine_left == 1);
        end
      end
    end
  end

  always @(posedge agent_clk) begin
    if (!rst_n) begin
      clean_running    <= 1'b0;
      clean_done_pulse <= 1'b0;
      clean_left       <= 0;
      clean_start_seen <= 1'b0;
    end else begin
      clean_start_seen <= remap_clean_start;
      clean_done_pulse <= 1'b0;
      if (remap_clean_start && !clean_start_seen && !clean_running) begin
        clean_running <= 1'b1;
        clean_left    <= clean_length;
      end else if (clean_running) begin
        if (clean_left == 0) begin
          clean_running    <= 1'b0;
          clean_done_pulse <= 1'b1;
        end else begin
          clean_left <= clean_left - 1;
        end
      end
    end
  end

  // ==========================================================================
  // Specification model: state
  // ==========================================================================

  longint                           cycle;
  logic                             first_sample;
  logic                             reset_previous;

  logic                             model_part_en;
  logic            [ NUM_PARTS-1:0] model_commit;
  logic            [          31:0] model_shadow_mask           [  NUM_PARTS];
  logic            [          31:0] model_active_mask           [  NUM_PARTS];
  logic            [          31:0] model_shadow_policy         [  NUM_PARTS];
  logic            [          31:0] model_active_policy         [  NUM_PARTS];
  logic            [          31:0] model_timer                 [  NUM_PARTS];
  logic            [          15:0] model_epoch                 [  NUM_PARTS];
  logic            [           4:0] model_irq_status;
  logic            [           4:0] model_irq_enable;
  logic            [          31:0] model_maint_ctrl;
  logic            [          31:0] model_maint_base_lo;
  logic            [          31:0] model_maint_base_hi;
  logic            [          31:0] model_maint_limit_lo;
  logic            [          31:0] model_maint_limit_hi;
  logic            [          31:0] model_maint_sel;
  logic            [           3:0] model_remap_region;
  logic            [          31:0] model_qos_word              [  MAX_PORTS] [         16];
  logic            [          31:0] model_region_start          [NUM_REGIONS];
  logic            [          31:0] model_region_limit          [NUM_REGIONS];
  logic            [          31:0] model_region_ctrl           [NUM_REGIONS];
  mnd_region_t                      model_region_active         [NUM_REGIONS];
  logic            [          31:0] model_counter               [  NUM_PARTS] [   COUNTERS];
  logic            [          31:0] model_pf_counter            [  NUM_PARTS] [PF_COUNTERS];
  logic            [          31:0] model_shadow_prefetch       [  NUM_PARTS];
  logic            [          31:0] model_active_prefetch       [  NUM_PARTS];

  // Shadow state as the register file holds it in the previous cycle, which
  // a boundary seen now applies: a write in the boundary's own cycle is not
  // applied at it
  logic            [ NUM_PARTS-1:0] commit_written;
  logic            [ NUM_PARTS-1:0] commit_before;
  logic            [          31:0] shadow_mask_before          [  NUM_PARTS];
  logic            [          31:0] shadow_policy_before        [  NUM_PARTS];
  logic            [          31:0] shadow_prefetch_before      [  NUM_PARTS];
  logic            [          31:0] model_pf_disable;
  logic            [ NUM_PARTS-1:0] model_part_change;
  logic                             pf_old_now;
  logic                             pf_old_previous;
  longint                           last_pf_event;

  logic                             model_err_valid;
  logic                             model_err_overflow;
  logic                             model_err_ever;
  mnd_err_evt_t                     model_err_record;
  logic            [   SLICE_W-1:0] model_err_slice;

  logic                             model_gen;
  logic                             model_gen_pending;
  logic                             model_reclaim_due;
  logic                             model_reclaim_waiting;
  logic                             model_reclaim_drained;
  longint                           model_reclaim_drained_cycle;
  logic                             model_maint_running;
  logic                             model_engine_busy;
  logic                             model_engine_user;
  logic                             model_maint_due;
  longint                           model_maint_due_cycle;
  mnd_maint_cmd_t                   model_maint_expected;
  logic            [   SLICE_W-1:0] model_maint_expected_slice;

  logic                             model_remap_busy;
  logic                             model_remap_toggled;
  logic                             model_remap_cleaning;
  mnd_region_t                      model_remap_entry;
  logic                             model_remap_drained;
  longint                           model_remap_drained_cycle;
  longint                           model_remap_start_cycle;
  longint                           model_remap_done_cycle;
  logic            [           3:0] model_remap_applied;
  logic                             model_remap_refused;
  int unsigned                      clean_wait;
  int unsigned                      gen_wait;
  int unsigned                      reclaim_wait;

  int unsigned                      advance_due                 [  NUM_PARTS];
  longint                           advance_deadline            [  NUM_PARTS];
  longint                           timer_reference             [  NUM_PARTS];
  logic                             timer_from_write            [  NUM_PARTS];
  logic            [          31:0] timer_before_write          [  NUM_PARTS];
  longint                           reference_before_write      [  NUM_PARTS];
  longint                           timer_write_cycle           [  NUM_PARTS];
  longint                           last_pulse                  [  NUM_PARTS];

  longint                           last_event;
  longint                           last_poison;
  longint                           last_drain_change;
  longint                           last_init_change;
  longint                           last_maint_activity;
  longint                           last_remap_activity;
  longint                           last_gen_toggle;

  logic            [ NUM_PORTS-1:0] busy_previous;
  logic            [ NUM_PORTS-1:0] busy_before_previous;
  logic            [NUM_SLICES-1:0] init_previous;
  logic            [NUM_SLICES-1:0] poison_full_previous;
  logic                             gen_previous;
  logic                             maint_start_previous;
  logic                             clean_start_previous;
  logic                             maint_busy_previous;

  int unsigned                      mismatch_run                [CHECK_KINDS];
  longint unsigned                  reads_checked;
  longint unsigned                  writes_applied;
  longint unsigned                  refusals_checked;
  longint unsigned                  boundaries_seen;
  longint unsigned                  toggles_seen;
  longint unsigned                  maint_starts_seen;
  longint unsigned                  reclaims_seen;
  longint unsigned                  cleans_seen;

  // ==========================================================================
  // Specification model: decode and access rules
  // ==========================================================================

  function automatic register_t decode_in(ref int unsigned cache[string],
                                          input logic [APB_ADDR_W-1:0] address);
    /*verilator no_inline_task*/
    register_t   target;
    int unsigned offset;
    target.kind  = REG_NONE;
    target.index = 0;
    target.item  = 0;
    if (address[1:0] != 2'b00) return target;

    if (address == header_value(cache, "MND_ID")) target.kind = REG_ID;
    else if (address == header_value(cache, "MND_VERSION")) target.kind = REG_VERSION;
    else if (address == header_value(cache, "MND_BUILD")) target.kind = REG_BUILD;
    else if (address == header_value(cache, "MND_GEOMETRY")) target.kind = REG_GEOMETRY;
    else if (address == header_value(cache, "MND_STATUS")) target.kind = REG_STATUS;
    else if (address == header_value(cache, "MND_CTRL")) target.kind = REG_CTRL;
    else if (address == header_value(cache, "MND_EPOCH_ADVANCE")) target.kind = REG_EPOCH_ADVANCE;
    else if (address == header_value(cache, "MND_COMMIT")) target.kind = REG_COMMIT;
    else if (address == header_value(cache, "MND_IRQ_STATUS")) target.kind = REG_IRQ_STATUS;
    else if (address == header_value(cache, "MND_IRQ_ENABLE")) target.kind = REG_IRQ_ENABLE;
    else if (address == header_value(cache, "MND_MAINT_CTRL")) target.kind = REG_MAINT_CTRL;
    else if (address == header_value(cache, "MND_MAINT_BASE_LO")) target.kind = REG_MAINT_BASE_LO;
    else if (address == header_value(cache, "MND_MAINT_BASE_HI")) target.kind = REG_MAINT_BASE_HI;
    else if (address == header_value(cache, "MND_MAINT_LIMIT_LO")) target.kind = REG_MAINT_LIMIT_LO;
    else if (address == header_value(cache, "MND_MAINT_LIMIT_HI")) target.kind = REG_MAINT_LIMIT_HI;
    else if (address == header_value(cache, "MND_MAINT_SEL")) target.kind = REG_MAINT_SEL;
    else if (address == header_value(cache, "MND_REMAP_CTRL")) target.kind = REG_REMAP_CTRL;
    else if (address == header_value(cache, "MND_PF_DISABLE")) target.kind = REG_PF_DISABLE;
    else if (address == header_value(cache, "MND_ERRLOG_STATUS")) target.kind = REG_ERRLOG_STATUS;
    else if (address == header_value(cache, "MND_ERRLOG_ADDR_LO")) target.kind = REG_ERRLOG_ADDR_LO;
    else if (address == header_value(cache, "MND_ERRLOG_ADDR_HI")) target.kind = REG_ERRLOG_ADDR_HI;

    else if (address >= header_value(
            cache, "MND_PART_BASE"
        ) && address < header_value(
            cache, "MND_PART_BASE"
        ) + header_value(
            cache, "MND_PARTITIONS"
        ) * header_value(
            cache, "MND_PART_STRIDE"
        )) begin
      offset       = address - header_value(cache, "MND_PART_BASE");
      target.index = offset / header_value(cache, "MND_PART_STRIDE");
      offset       = offset % header_value(cache, "MND_PART_STRIDE");
      if (offset == header_value(cache, "MND_PART_WAY_MASK")) target.kind = REG_WAY_MASK;
      else if (offset == header_value(cache, "MND_PART_POLICY")) target.kind = REG_POLICY;
      else if (offset == header_value(cache, "MND_PART_EPOCH_TIMER")) target.kind = REG_EPOCH_TIMER;
      else if (offset == header_value(cache, "MND_PART_ACTIVE_WAY_MASK"))
        target.kind = REG_ACTIVE_WAY_MASK;
      else if (offset == header_value(cache, "MND_PART_ACTIVE_POLICY"))
        target.kind = REG_ACTIVE_POLICY;
      else if (offset == header_value(cache, "MND_PART_EPOCH")) target.kind = REG_EPOCH;
      else if (offset == header_value(cache, "MND_PART_PREFETCH")) target.kind = REG_PREFETCH;
      else if (offset == header_value(cache, "MND_PART_ACTIVE_PREFETCH"))
        target.kind = REG_ACTIVE_PREFETCH;

    end else if (address >= header_value(
            cache, "MND_QOS_MAP_BASE"
        ) && address < header_value(
            cache, "MND_QOS_MAP_BASE"
        ) + NUM_PORTS * header_value(
            cache, "MND_QOS_MAP_PORT_STRIDE"
        )) begin
      offset       = address - header_value(cache, "MND_QOS_MAP_BASE");
      target.index = offset / header_value(cache, "MND_QOS_MAP_PORT_STRIDE");
      offset       = offset % header_value(cache, "MND_QOS_MAP_PORT_STRIDE");
      target.item  = offset / 4;
      if (target.item < header_value(
              cache, "MND_QOS_MAP_ENTRIES"
          ) / header_value(
              cache, "MND_QOS_MAP_ENTRIES_PER_REG"
          )) begin
        target.kind = REG_QOS_MAP;
      end

    end else if (address >= header_value(
            cache, "MND_REGION_BASE"
        ) && address < header_value(
            cache, "MND_REGION_BASE"
        ) + header_value(
            cache, "MND_REGIONS"
        ) * header_value(
            cache, "MND_REGION_STRIDE"
        )) begin
      offset       = address - header_value(cache, "MND_REGION_BASE");
      target.index = offset / header_value(cache, "MND_REGION_STRIDE");
      offset       = offset % header_value(cache, "MND_REGION_STRIDE");
      if (offset == header_value(cache, "MND_REGION_START")) target.kind = REG_REGION_START;
      else if (offset == header_value(cache, "MND_REGION_LIMIT")) target.kind = REG_REGION_LIMIT;
      else if (offset == header_value(cache, "MND_REGION_CTRL")) target.kind = REG_REGION_CTRL;
      else if (offset == header_value(cache, "MND_REGION_ACTIVE_CTRL"))
        target.kind = REG_REGION_ACTIVE_CTRL;

    end else if (address >= header_value(
            cache, "MND_CNT_BASE"
        ) && address < header_value(
            cache, "MND_CNT_BASE"
        ) + header_value(
            cache, "MND_PARTITIONS"
        ) * header_value(
            cache, "MND_CNT_STRIDE"
        )) begin
      offset       = address - header_value(cache, "MND_CNT_BASE");
      target.index = offset / header_value(cache, "MND_CNT_STRIDE");
      offset       = offset % header_value(cache, "MND_CNT_STRIDE");
      for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
        if (offset == counter_offset_in(cache, counter)) begin
          target.kind = REG_COUNTER;
          target.item = counter;
        end
      end

    end else if (address >= header_value(
            cache, "MND_PF_CNT_BASE"
        ) && address < header_value(
            cache, "MND_PF_CNT_BASE"
        ) + header_value(
            cache, "MND_PARTITIONS"
        ) * header_value(
            cache, "MND_PF_CNT_STRIDE"
        )) begin
      offset       = address - header_value(cache, "MND_PF_CNT_BASE");
      target.index = offset / header_value(cache, "MND_PF_CNT_STRIDE");
      offset       = offset % header_value(cache, "MND_PF_CNT_STRIDE");
      for (int unsigned counter = 0; counter < PF_COUNTERS; counter++) begin
        if (offset == pf_counter_offset_in(cache, counter)) begin
          target.kind = REG_PF_COUNTER;
          target.item = counter;
        end
      end

    end else if (address >= header_value(
            cache, "MND_POISON_BASE"
        ) && address < header_value(
            cache, "MND_POISON_BASE"
        ) + NUM_SLICES * header_value(
            cache, "MND_POISON_SLICE_STRIDE"
        )) begin
      offset       = address - header_value(cache, "MND_POISON_BASE");
      target.index = offset / header_value(cache, "MND_POISON_SLICE_STRIDE");
      offset       = offset % header_value(cache, "MND_POISON_SLICE_STRIDE");
      target.item  = offset / header_value(cache, "MND_POISON_ENTRY_STRIDE");
      offset       = offset % header_value(cache, "MND_POISON_ENTRY_STRIDE");
      if (target.item < header_value(cache, "MND_POISON_ENTRIES")) begin
        if (offset == header_value(cache, "MND_POISON_LO")) target.kind = REG_POISON_LO;
        else if (offset == header_value(cache, "MND_POISON_HI")) target.kind = REG_POISON_HI;
      end
    end
    return target;
  endfunction

  function automatic register_t decode(logic [APB_ADDR_W-1:0] address);
    return decode_in(header_cache, address);
  endfunction

  function automatic bit is_read_only(register_kind_e kind);
    case (kind)
      REG_ID, REG_VERSION, REG_BUILD, REG_GEOMETRY, REG_STATUS, REG_ERRLOG_ADDR_LO,
      REG_ERRLOG_ADDR_HI, REG_ACTIVE_WAY_MASK, REG_ACTIVE_POLICY, REG_EPOCH,
      REG_ACTIVE_PREFETCH, REG_REGION_ACTIVE_CTRL, REG_POISON_LO, REG_POISON_HI:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit is_secure_read(register_kind_e kind);
    case (kind)
      REG_ERRLOG_STATUS, REG_ERRLOG_ADDR_LO, REG_ERRLOG_ADDR_HI, REG_WAY_MASK, REG_POLICY,
      REG_EPOCH_TIMER, REG_ACTIVE_WAY_MASK, REG_ACTIVE_POLICY, REG_EPOCH, REG_PREFETCH,
      REG_ACTIVE_PREFETCH, REG_QOS_MAP, REG_COUNTER, REG_PF_COUNTER, REG_POISON_LO, REG_POISON_HI:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit expect_error(register_t target, logic write, logic secure);
    if (target.kind == REG_NONE) return 1'b1;
    if (write) return !secure || is_read_only(target.kind);
    return !secure && is_secure_read(target.kind);
  endfunction

  function automatic logic [31:0] policy_mask();
    return h("MND_POLICY_READ_ALLOC") | h("MND_POLICY_WRITE_ALLOC") | h("MND_POLICY_STASH_EN") |
        (h("MND_POLICY_PROT_CAP_MASK") << h("MND_POLICY_PROT_CAP_SHIFT")) |
        (h("MND_POLICY_MAX_AGE_MASK") << h("MND_POLICY_MAX_AGE_SHIFT")) |
        (h("MND_POLICY_CLASS_MASK") << h("MND_POLICY_CLASS_SHIFT"));
  endfunction

  function automatic logic [31:0] prefetch_mask();
    return h("MND_PREFETCH_ENABLE") |
        (h("MND_PREFETCH_DISTANCE_MASK") << h("MND_PREFETCH_DISTANCE_SHIFT"));
  endfunction

  function automatic logic [31:0] pf_disable_mask();
    return (32'd1 << h("MND_REGIONS")) - 1;
  endfunction

  // DISTANCE 0 acts as 1 and values above 32 act as 32
  function automatic logic [31:0] prefetch_in_force(logic [31:0] value);
    logic [31:0] distance;
    distance = field(value, "MND_PREFETCH_DISTANCE_SHIFT", "MND_PREFETCH_DISTANCE_MASK");
    if (distance == 0) distance = 1;
    if (distance > h("MND_PREFETCH_DISTANCE_MAX")) distance = h("MND_PREFETCH_DISTANCE_MAX");
    return (value & h("MND_PREFETCH_ENABLE")) | (distance << h("MND_PREFETCH_DISTANCE_SHIFT"));
  endfunction

  function automatic logic [31:0] region_ctrl_mask();
    return h("MND_REGION_CTRL_ENABLE") | h("MND_REGION_CTRL_PINNED") |
        (h("MND_REGION_CTRL_SLICE_MASK") << h("MND_REGION_CTRL_SLICE_SHIFT"));
  endfunction

  function automatic logic [31:0] maint_sel_mask();
    return (h("MND_MAINT_SEL_PART_MASK") << h("MND_MAINT_SEL_PART_SHIFT")) |
        (h("MND_MAINT_SEL_WAY_MASK") << h("MND_MAINT_SEL_WAY_SHIFT")) |
        (h("MND_MAINT_SEL_SET_MASK") << h("MND_MAINT_SEL_SET_SHIFT")) |
        (h("MND_MAINT_SEL_SLICE_MASK") << h("MND_MAINT_SEL_SLICE_SHIFT"));
  endfunction

  function automatic logic [31:0] maint_ctrl_mask();
    return (h("MND_MAINT_CTRL_OP_MASK") << h("MND_MAINT_CTRL_OP_SHIFT")) |
        (h("MND_MAINT_CTRL_KIND_MASK") << h("MND_MAINT_CTRL_KIND_SHIFT"));
  endfunction

  function automatic logic [31:0] irq_mask();
    return h("MND_IRQ_ERR_UNCORR") | h("MND_IRQ_LOST_DATA") | h("MND_IRQ_POISON_FULL") |
        h("MND_IRQ_MAINT_DONE") | h("MND_IRQ_MEM_RESP");
  endfunction

  function automatic logic [31:0] qos_word_mask();
    logic [31:0] mask = '0;
    for (int unsigned entry = 0; entry < h("MND_QOS_MAP_ENTRIES_PER_REG"); entry++) begin
      mask |= h("MND_QOS_MAP_ENTRY_MASK") << (entry * h("MND_QOS_MAP_ENTRY_BITS"));
    end
    return mask;
  endfunction

  function automatic logic [31:0] field(logic [31:0] value, string shift, string mask);
    return (value >> h(shift)) & h(mask);
  endfunction

  function automatic logic [31:0] byte_lanes(logic [3:0] strobes);
    return {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strobes, logic [31:0] mask);
    logic [31:0] lanes = byte_lanes(strobes);
    return ((old_value & ~lanes) | (data & lanes)) & mask;
  endfunction

  // CLASS 3 is stored as bulk
  function automatic logic [31:0] store_policy(logic [31:0] value);
    logic [31:0] class_field;
    class_field = field(value, "MND_POLICY_CLASS_SHIFT", "MND_POLICY_CLASS_MASK");
    if (class_field == 3) begin
      value &= ~(h("MND_POLICY_CLASS_MASK") << h("MND_POLICY_CLASS_SHIFT"));
      value |= h("MND_CLASS_BULK") << h("MND_POLICY_CLASS_SHIFT");
    end
    return value;
  endfunction

  function automatic mnd_region_t region_entry(logic [31:0] start, logic [31:0] limit,
                                               logic [31:0] ctrl);
    mnd_region_t entry;
    entry.enable = |(ctrl & h("MND_REGION_CTRL_ENABLE"));
    entry.pinned = |(ctrl & h("MND_REGION_CTRL_PINNED"));
    entry.slice =
        SLICE_W'(field(ctrl, "MND_REGION_CTRL_SLICE_SHIFT", "MND_REGION_CTRL_SLICE_MASK"));
    entry.base = (ADDR_W - 12)'(start);
    entry.limit = (ADDR_W - 12)'(limit);
    return entry;
  endfunction

  function automatic logic [31:0] region_ctrl_value(mnd_region_t entry);
    logic [31:0] value = '0;
    if (entry.enable) value |= h("MND_REGION_CTRL_ENABLE");
    if (entry.pinned) value |= h("MND_REGION_CTRL_PINNED");
    value |= 32'(entry.slice) << h("MND_REGION_CTRL_SLICE_SHIFT");
    return value;
  endfunction

  function automatic logic [PART_W-1:0] qos_entry(int unsigned port, int unsigned index);
    logic [31:0] word;
    word = model_qos_word[port][index/h("MND_QOS_MAP_ENTRIES_PER_REG")];
    return PART_W'((word >> ((index % h(
        "MND_QOS_MAP_ENTRIES_PER_REG"
    )) * h(
        "MND_QOS_MAP_ENTRY_BITS"
    ))) & h(
        "MND_QOS_MAP_ENTRY_MASK"
    ));
  endfunction

  function automatic bit recent(longint moment);
    return (cycle - moment) < QUIET_CYCLES;
  endfunction

  // ==========================================================================
  // Specification model: register reads
  // ==========================================================================

  // The compare mask leaves out fields whose value the specification leaves
  // open (the error log after a clear) and fields fed by inputs that changed
  // within QUIET_CYCLES.
  function automatic void model_read(register_t target, output logic [31:0] value,
                                     output logic [31:0] compare);
    value   = '0;
    compare = '1;
    case (target.kind)
      REG_ID: value = h("MND_ID_VALUE");
      REG_VERSION: value = h("MND_VERSION_VALUE");
      REG_BUILD: begin
        value = (NUM_SLICES << h("MND_BUILD_SLICES_SHIFT")) |
            (NUM_PORTS << h("MND_BUILD_PORTS_SHIFT")) |
            (NUM_MEM_PORTS << h("MND_BUILD_MEM_PORTS_SHIFT")) |
            ($clog2(NUM_SETS) << h("MND_BUILD_LOG2_SETS_SHIFT"));
      end
      REG_GEOMETRY: begin
        value = (NUM_WAYS << h("MND_GEOMETRY_WAYS_SHIFT")) |
            (NUM_MSHRS << h("MND_GEOMETRY_MSHRS_SHIFT"));
      end
      REG_STATUS: begin
        if (&slice_init_done) value |= h("MND_STATUS_INIT_DONE");
        if (|old_gen_busy || pf_old_previous) value |= h("MND_STATUS_DRAIN_BUSY");
        if (model_remap_busy) value |= h("MND_STATUS_REMAP_BUSY");
        if (model_maint_running || model_engine_busy) value |= h("MND_STATUS_MAINT_BUSY");
        if (|slice_poison_full) value |= h("MND_STATUS_POISON_FULL");
        if (model_gen) value |= h("MND_STATUS_GEN");
        if (recent(last_init_change)) compare &= ~h("MND_STATUS_INIT_DONE");
        if (recent(last_drain_change)) compare &= ~h("MND_STATUS_DRAIN_BUSY");
        if (recent(last_remap_activity)) compare &= ~h("MND_STATUS_REMAP_BUSY");
        if (recent(last_maint_activity)) compare &= ~h("MND_STATUS_MAINT_BUSY");
        if (recent(last_poison)) compare &= ~h("MND_STATUS_POISON_FULL");
        if (recent(last_gen_toggle)) compare &= ~h("MND_STATUS_GEN");
      end
      REG_CTRL: value = model_part_en ? h("MND_CTRL_PART_EN") : 0;
      REG_EPOCH_ADVANCE: value = '0;
      REG_COMMIT: begin
        value = 32'(model_commit);
        for (int unsigned part = 0; part < NUM_PARTS; part++) begin
          if (recent(last_pulse[part])) compare[part] = 1'b0;
        end
      end
      REG_IRQ_STATUS: begin
        value = 32'(model_irq_status);
        if (recent(last_event)) begin
          compare &= ~(h("MND_IRQ_ERR_UNCORR") | h("MND_IRQ_LOST_DATA") | h("MND_IRQ_POISON_FULL") |
                       h("MND_IRQ_MEM_RESP"));
        end
        if (recent(last_poison)) compare &= ~h("MND_IRQ_POISON_FULL");
        if (recent(last_maint_activity)) compare &= ~h("MND_IRQ_MAINT_DONE");
      end
      REG_IRQ_ENABLE: value = 32'(model_irq_enable);
      REG_PF_DISABLE: value = model_pf_disable;
      REG_MAINT_CTRL: begin
        value = model_maint_ctrl;
        if (model_maint_running || model_engine_busy) value |= h("MND_MAINT_CTRL_START");
        if (recent(last_maint_activity)) compare &= ~h("MND_MAINT_CTRL_START");
      end
      REG_MAINT_BASE_LO: value = model_maint_base_lo;
      REG_MAINT_BASE_HI: value = model_maint_base_hi;
      REG_MAINT_LIMIT_LO: value = model_maint_limit_lo;
      REG_MAINT_LIMIT_HI: value = model_maint_limit_hi;
      REG_MAINT_SEL: value = model_maint_sel;
      REG_REMAP_CTRL: begin
        value = 32'(model_remap_region) << h("MND_REMAP_CTRL_REGION_SHIFT");
        if (model_remap_busy) value |= h("MND_REMAP_CTRL_START");
        if (model_remap_refused) value |= h("MND_REMAP_CTRL_REFUSED");
        if (recent(last_remap_activity)) begin
          compare &= ~(h("MND_REMAP_CTRL_START") | h("MND_REMAP_CTRL_REFUSED"));
        end
      end
      REG_ERRLOG_STATUS: begin
        if (model_err_valid) value |= h("MND_ERRLOG_VALID");
        if (model_err_overflow) value |= h("MND_ERRLOG_OVERFLOW");
        value |= 32'(model_err_record.kind) << h("MND_ERRLOG_KIND_SHIFT");
        value |= 32'(model_err_slice) << h("MND_ERRLOG_SLICE_SHIFT");
        value |= 32'(model_err_record.part) << h("MND_ERRLOG_PART_SHIFT");
        value |= 32'(model_err_record.way) << h("MND_ERRLOG_WAY_SHIFT");
        value |= 32'(model_err_record.set) << h("MND_ERRLOG_SET_SHIFT");
        if (!model_err_valid && model_err_ever) begin
          compare = h("MND_ERRLOG_VALID") | h("MND_ERRLOG_OVERFLOW");
        end
        // PART, WAY and SET are not defined for a memory response error
        if (model_err_ever && model_err_record.kind == ERR_MEM_RESP) begin
          compare &= ~((h("MND_ERRLOG_PART_MASK") << h("MND_ERRLOG_PART_SHIFT")) |
                       (h("MND_ERRLOG_WAY_MASK") << h("MND_ERRLOG_WAY_SHIFT")) |
                       (h("MND_ERRLOG_SET_MASK") << h("MND_ERRLOG_SET_SHIFT")));
        end
        if (recent(last_event)) compare = '0;
      end
      REG_ERRLOG_ADDR_LO: begin
        value = {model_err_record.line[25:0], 6'b0};
        if (!model_err_valid && model_err_ever) compare = ~ADDR_LO_MASK;
        if (model_err_ever && model_err_record.kind == ERR_MEM_RESP) compare &= ~ADDR_LO_MASK;
        if (recent(last_event)) compare = '0;
      end
      REG_ERRLOG_ADDR_HI: begin
        value = 32'(model_err_record.line[LINE_ADDR_W-1:26]);
        if (!model_err_valid && model_err_ever) compare = ~ADDR_HI_MASK;
        if (model_err_ever && model_err_record.kind == ERR_MEM_RESP) compare &= ~ADDR_HI_MASK;
        if (recent(last_event)) compare = '0;
      end
      REG_WAY_MASK: value = model_shadow_mask[target.index];
      REG_POLICY: value = model_shadow_policy[target.index];
      REG_EPOCH_TIMER: value = model_timer[target.index];
      REG_ACTIVE_WAY_MASK: begin
        value = model_active_mask[target.index];
        if (recent(last_pulse[target.index])) compare = '0;
      end
      REG_ACTIVE_POLICY: begin
        value = model_active_policy[target.index];
        if (recent(last_pulse[target.index])) compare = '0;
      end
      REG_EPOCH: begin
        value = 32'(model_epoch[target.index]);
        if (recent(last_pulse[target.index])) compare = '0;
      end
      REG_PREFETCH: value = model_shadow_prefetch[target.index];
      REG_ACTIVE_PREFETCH: begin
        value = model_active_prefetch[target.index];
        if (recent(last_pulse[target.index])) compare = '0;
      end
      REG_QOS_MAP: value = model_qos_word[target.index][target.item];
      REG_REGION_START: value = model_region_start[target.index];
      REG_REGION_LIMIT: value = model_region_limit[target.index];
      REG_REGION_CTRL: value = model_region_ctrl[target.index];
      REG_REGION_ACTIVE_CTRL: begin
        value = region_ctrl_value(model_region_active[target.index]);
        if (recent(last_remap_activity)) compare = '0;
      end
      REG_COUNTER: begin
        value = model_counter[target.index][target.item];
        if (recent(last_event)) compare = '0;
      end
      REG_PF_COUNTER: begin
        value = model_pf_counter[target.index][target.item];
        if (recent(last_pf_event)) compare = '0;
      end
      REG_POISON_LO: begin
        if (poison_valid[target.index][target.item]) begin
          value = {poison_line[target.index][target.item][25:0], 6'b0} | h("MND_POISON_LO_VALID");
        end else begin
          compare = ~ADDR_LO_MASK;
        end
      end
      REG_POISON_HI: begin
        if (poison_valid[target.index][target.item]) begin
          value = 32'(poison_line[target.index][target.item][LINE_ADDR_W-1:26]);
        end else begin
          compare = ~ADDR_HI_MASK;
        end
      end
      default: value = '0;
    endcase
  endfunction

  // ==========================================================================
  // Specification model: register writes
  // ==========================================================================

  function automatic void generation_change();
    model_gen_pending = 1'b1;
  endfunction

  function automatic void model_write(register_t target, logic [31:0] data, logic [3:0] strobes);
    logic [31:0] written;
    logic [31:0] value;
    logic        enable;
    written = data & byte_lanes(strobes);
    writes_applied++;
    case (target.kind)
      REG_CTRL: begin
        value =
            merge(model_part_en ? h("MND_CTRL_PART_EN") : 0, data, strobes, h("MND_CTRL_PART_EN"));
        enable = |value;
        if (enable != model_part_en) begin
          generation_change();
          if (enable) model_reclaim_waiting = 1'b1;
        end
        model_part_en = enable;
      end
      REG_EPOCH_ADVANCE: begin
        for (int unsigned part = 0; part < NUM_PARTS; part++) begin
          if (written[part]) begin
            advance_due[part]++;
            advance_deadline[part] = cycle + ADVANCE_DEADLINE;
          end
        end
      end
      REG_COMMIT: begin
        model_commit |= NUM_PARTS'(written & EPOCH_PARTITIONS);
        commit_written |= NUM_PARTS'(written & EPOCH_PARTITIONS);
      end
      REG_IRQ_STATUS: model_irq_status &= ~5'(written & irq_mask());
      REG_IRQ_ENABLE:
      model_irq_enable = 5'(merge(32'(model_irq_enable), data, strobes, irq_mask()));
      REG_MAINT_CTRL: begin
        model_maint_ctrl = merge(model_maint_ctrl, data, strobes, maint_ctrl_mask());
        if ((written & h(
                "MND_MAINT_CTRL_START"
            )) != 0 && !model_maint_running && !model_engine_busy) begin
          model_maint_running = 1'b1;
          model_maint_due = 1'b1;
          model_maint_due_cycle = cycle;
          model_maint_expected = expected_maint_cmd();
          model_maint_expected_slice = SLICE_W
              '(field(model_maint_sel, "MND_MAINT_SEL_SLICE_SHIFT", "MND_MAINT_SEL_SLICE_MASK"));
          last_maint_activity = cycle;
        end
      end
      REG_MAINT_BASE_LO:
      model_maint_base_lo = merge(model_maint_base_lo, data, strobes, ADDR_LO_MASK);
      REG_MAINT_BASE_HI:
      model_maint_base_hi = merge(model_maint_base_hi, data, strobes, ADDR_HI_MASK);
      REG_MAINT_LIMIT_LO:
      model_maint_limit_lo = merge(model_maint_limit_lo, data, strobes, ADDR_LO_MASK);
      REG_MAINT_LIMIT_HI:
      model_maint_limit_hi = merge(model_maint_limit_hi, data, strobes, ADDR_HI_MASK);
      REG_MAINT_SEL: model_maint_sel = merge(model_maint_sel, data, strobes, maint_sel_mask());
      REG_REMAP_CTRL: begin
        if ((written & h("MND_REMAP_CTRL_START")) != 0) begin
          if (!model_remap_busy) begin
            model_remap_region =
                4'(field(data, "MND_REMAP_CTRL_REGION_SHIFT", "MND_REMAP_CTRL_REGION_MASK"));
            model_remap_busy = 1'b1;
            model_remap_refused = 1'b0;
            model_remap_toggled = 1'b0;
            model_remap_cleaning = 1'b0;
            model_remap_drained = 1'b0;
            model_remap_start_cycle = cycle;
            last_remap_activity = cycle;
            clean_wait = 0;
            generation_change();
          end
        end else begin
          model_remap_region = 4'(field(
              merge(
                  32'(model_remap_region) << h("MND_REMAP_CTRL_REGION_SHIFT"), data, strobes, '1
              ),
              "MND_REMAP_CTRL_REGION_SHIFT",
              "MND_REMAP_CTRL_REGION_MASK"
          ));
        end
      end
      REG_ERRLOG_STATUS: begin
        if ((written & h("MND_ERRLOG_VALID")) != 0) begin
          model_err_valid    = 1'b0;
          model_err_overflow = 1'b0;
        end
      end
      REG_WAY_MASK: begin
        model_shadow_mask[target.index] =
            merge(model_shadow_mask[target.index], data, strobes, WAY_MASK_MASK);
      end
      REG_POLICY: begin
        model_shadow_policy[target.index] =
            store_policy(merge(model_shadow_policy[target.index], data, strobes, policy_mask()));
      end
      REG_EPOCH_TIMER: begin
        if (!timer_from_write[target.index]) begin
          timer_before_write[target.index]     = model_timer[target.index];
          reference_before_write[target.index] = timer_reference[target.index];
        end
        timer_write_cycle[target.index] = cycle;
        model_timer[target.index] = merge(model_timer[target.index], data, strobes, '1);
        timer_reference[target.index] = cycle;
        timer_from_write[target.index] = 1'b1;
      end
      REG_QOS_MAP: begin
        model_qos_word[target.index][target.item] =
            merge(model_qos_word[target.index][target.item], data, strobes, qos_word_mask());
      end
      REG_REGION_START: begin
        model_region_start[target.index] =
            merge(model_region_start[target.index], data, strobes, h("MND_REGION_PAGE_MASK"));
      end
      REG_REGION_LIMIT: begin
        model_region_limit[target.index] =
            merge(model_region_limit[target.index], data, strobes, h("MND_REGION_PAGE_MASK"));
      end
      REG_REGION_CTRL: begin
        model_region_ctrl[target.index] =
            merge(model_region_ctrl[target.index], data, strobes, region_ctrl_mask());
      end
      REG_COUNTER: model_counter[target.index][target.item] = '0;
      REG_PF_COUNTER: model_pf_counter[target.index][target.item] = '0;
      REG_PF_DISABLE: model_pf_disable = merge(model_pf_disable, data, strobes, pf_disable_mask());
      REG_PREFETCH: begin
        model_shadow_prefetch[target.index] =
            merge(model_shadow_prefetch[target.index], data, strobes, prefetch_mask());
      end
      default: ;
    endcase
  endfunction

  function automatic mnd_maint_cmd_t expected_maint_cmd();
    mnd_maint_cmd_t command;
    logic [31:0]    operation;
    operation = field(model_maint_ctrl, "MND_MAINT_CTRL_OP_SHIFT", "MND_MAINT_CTRL_OP_MASK");
    command = '0;
    command.op = (operation == 3) ? MAINT_CLEAN_INV : mnd_maint_op_e'(operation);
    command.kind = mnd_maint_kind_e
        '(field(model_maint_ctrl, "MND_MAINT_CTRL_KIND_SHIFT", "MND_MAINT_CTRL_KIND_MASK"));
    command.base = {model_maint_base_hi[7:0], model_maint_base_lo[31:6]};
    command.limit = {model_maint_limit_hi[7:0], model_maint_limit_lo[31:6]};
    command.part =
        PART_W'(field(model_maint_sel, "MND_MAINT_SEL_PART_SHIFT", "MND_MAINT_SEL_PART_MASK"));
    command.set =
        SET_W'(field(model_maint_sel, "MND_MAINT_SEL_SET_SHIFT", "MND_MAINT_SEL_SET_MASK"));
    command.way =
        WAY_W'(field(model_maint_sel, "MND_MAINT_SEL_WAY_SHIFT", "MND_MAINT_SEL_WAY_MASK"));
    return command;
  endfunction

  // ==========================================================================
  // Specification model: reset
  // ==========================================================================

  function automatic void model_reset();
    model_part_en  = 1'b0;
    model_commit   = '0;
    commit_written = '0;
    commit_before  = '0;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      model_shadow_mask[part]      = h("MND_PART_WAY_MASK_RESET");
      model_active_mask[part]      = h("MND_PART_WAY_MASK_RESET");
      model_shadow_policy[part]    = h("MND_PART_POLICY_RESET");
      model_active_policy[part]    = h("MND_PART_POLICY_RESET");
      model_shadow_prefetch[part]  = h("MND_PART_PREFETCH_RESET");
      shadow_mask_before[part]     = h("MND_PART_WAY_MASK_RESET");
      shadow_policy_before[part]   = h("MND_PART_POLICY_RESET");
      shadow_prefetch_before[part] = h("MND_PART_PREFETCH_RESET");
      model_active_prefetch[part]  = h("MND_PART_PREFETCH_RESET");
      for (int unsigned counter = 0; counter < PF_COUNTERS; counter++) begin
        model_pf_counter[part][counter] = '0;
      end
      model_timer[part]            = '0;
      model_epoch[part]            = '0;
      advance_due[part]            = 0;
      advance_deadline[part]       = 0;
      timer_reference[part]        = cycle;
      timer_from_write[part]       = 1'b0;
      timer_before_write[part]     = '0;
      reference_before_write[part] = cycle;
      timer_write_cycle[part]      = cycle;
      last_pulse[part]             = cycle;
      for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
        model_counter[part][counter] = '0;
      end
    end
    for (int unsigned port = 0; port < MAX_PORTS; port++) begin
      for (int unsigned word = 0; word < 16; word++) model_qos_word[port][word] = '0;
    end
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      model_region_start[region]  = '0;
      model_region_limit[region]  = '0;
      model_region_ctrl[region]   = '0;
      model_region_active[region] = '0;
    end
    model_irq_status            = '0;
    model_irq_enable            = '0;
    model_pf_disable            = '0;
    model_part_change           = '0;
    pf_old_now                  = 1'b0;
    last_pf_event               = cycle;
    model_maint_ctrl            = '0;
    model_maint_base_lo         = '0;
    model_maint_base_hi         = '0;
    model_maint_limit_lo        = '0;
    model_maint_limit_hi        = '0;
    model_maint_sel             = '0;
    model_remap_region          = '0;
    model_err_valid             = 1'b0;
    model_err_overflow          = 1'b0;
    model_err_ever              = 1'b0;
    model_err_record            = '0;
    model_err_slice             = '0;
    model_gen                   = 1'b0;
    model_gen_pending           = 1'b0;
    model_reclaim_due           = 1'b0;
    model_reclaim_waiting       = 1'b0;
    model_reclaim_drained       = 1'b0;
    model_reclaim_drained_cycle = 0;
    model_maint_running         = 1'b0;
    model_engine_busy           = 1'b0;
    model_engine_user           = 1'b0;
    model_maint_due             = 1'b0;
    model_maint_due_cycle       = 0;
    model_maint_expected        = '0;
    model_maint_expected_slice  = '0;
    model_remap_busy            = 1'b0;
    model_remap_toggled         = 1'b0;
    model_remap_cleaning        = 1'b0;
    model_remap_drained         = 1'b0;
    model_remap_drained_cycle   = 0;
    model_remap_start_cycle     = 0;
    model_remap_done_cycle      = 0;
    model_remap_applied         = '0;
    model_remap_refused         = 1'b0;
    clean_wait                  = 0;
    gen_wait                    = 0;
    reclaim_wait                = 0;
    last_event                  = cycle;
    last_poison                 = cycle;
    last_drain_change           = cycle;
    last_init_change            = cycle;
    last_maint_activity         = cycle;
    last_remap_activity         = cycle;
    last_gen_toggle             = cycle;
    for (int check = 0; check < CHECK_KINDS; check++) mismatch_run[check] = 0;
  endfunction

  // ==========================================================================
  // Monitor: outputs against the model
  // ==========================================================================

  function automatic void persist(output_check_e check, bit agree, int unsigned tolerance,
                                  string text);
    if (agree) begin
      mismatch_run[check] = 0;
    end else begin
      mismatch_run[check]++;
      if (mismatch_run[check] == tolerance + 1) begin
        tb_error($sformatf("cycle %0d: %s", cycle, text));
      end
    end
  endfunction

  function automatic bit part_cfg_matches(mnd_part_cfg_t actual, logic [31:0] mask,
                                          logic [31:0] policy);
    logic [31:0] cap;
    cap = field(policy, "MND_POLICY_PROT_CAP_SHIFT", "MND_POLICY_PROT_CAP_MASK");
    if (actual.way_mask !== mask[MAX_WAYS-1:0]) return 1'b0;
    if (actual.read_alloc !== |(policy & h("MND_POLICY_READ_ALLOC"))) return 1'b0;
    if (actual.write_alloc !== |(policy & h("MND_POLICY_WRITE_ALLOC"))) return 1'b0;
    if (actual.stash_en !== |(policy & h("MND_POLICY_STASH_EN"))) return 1'b0;
    if (actual.max_age !== AGE_W'(field(
            policy, "MND_POLICY_MAX_AGE_SHIFT", "MND_POLICY_MAX_AGE_MASK"
        ))) begin
      return 1'b0;
    end
    if (32'(actual.lat_class) !== field(
            policy, "MND_POLICY_CLASS_SHIFT", "MND_POLICY_CLASS_MASK"
        )) begin
      return 1'b0;
    end
    // Caps above 8 act as 8, so either form may reach the slices
    if (cap > MAX_PROT_CAP) return actual.prot_cap === cap || actual.prot_cap === MAX_PROT_CAP;
    return actual.prot_cap === cap;
  endfunction

  function automatic bit pf_cfg_matches(mnd_pf_cfg_t actual, logic [31:0] expected);
    return actual.enable === |(expected & h("MND_PREFETCH_ENABLE")) && 32'(actual.distance) ===
        field(expected, "MND_PREFETCH_DISTANCE_SHIFT", "MND_PREFETCH_DISTANCE_MASK");
  endfunction

  function automatic bit region_matches(mnd_region_t actual, mnd_region_t expected);
    return actual.enable === expected.enable && actual.pinned === expected.pinned &&
        (actual.slice & SLICE_FIELD) === (expected.slice & SLICE_FIELD) &&
        actual.base === expected.base && actual.limit === expected.limit;
  endfunction

  function automatic void check_reset_outputs();
    bit agree = 1'b1;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      agree &= part_cfg_matches(
          cfg_bus.part_cfg[part], h("MND_PART_WAY_MASK_RESET"), h("MND_PART_POLICY_RESET")
      );
      agree &= (cfg_bus.max_age[part] === '0);
      agree &= pf_cfg_matches(cfg_bus.pf_cfg[part], h("MND_PART_PREFETCH_RESET"));
    end
    agree &= (cfg_bus.pf_disable === '0) && (cfg_bus.part_change === '0);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned index = 0; index < QOS_MAP_ENTRIES; index++) begin
        agree &= (cfg_bus.qos_map[port][index] === '0);
      end
    end
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      agree &= region_matches(cfg_bus.region[region], '0);
    end
    agree &= (cfg_bus.part_en === 1'b0) && (cfg_bus.gen === 1'b0) && (cfg_bus.accept === 1'b0);
    agree &= (cfg_bus.epoch_pulse === '0);
    if (!agree)
      tb_error($sformatf("cycle %0d: settings output left its reset value in reset", cycle));
    if (irq !== 1'b0) tb_error($sformatf("cycle %0d: irq high in reset", cycle));
    if (maint_start !== 1'b0) tb_error($sformatf("cycle %0d: maint_start in reset", cycle));
    if (remap_clean_start !== 1'b0)
      tb_error($sformatf("cycle %0d: remap_clean_start in reset", cycle));
    if (!rst_n && pready !== 1'b0) tb_error($sformatf("cycle %0d: PREADY high in reset", cycle));
  endfunction

  function automatic void check_outputs();
    bit agree;
    bit accept_expected;

    agree = 1'b1;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      agree &= part_cfg_matches(
          cfg_bus.part_cfg[part], model_active_mask[part], model_active_policy[part]
      );
      agree &= (32'(cfg_bus.max_age[part]) === field(
          model_active_policy[part], "MND_POLICY_MAX_AGE_SHIFT", "MND_POLICY_MAX_AGE_MASK"
      ));
    end
    persist(CHECK_PARTITION, agree, OUTPUT_TOLERANCE,
            "cfg.part_cfg or cfg.max_age differs from the active settings");

    agree = 1'b1;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      agree &= pf_cfg_matches(cfg_bus.pf_cfg[part], model_active_prefetch[part]);
    end
    persist(CHECK_PREFETCH, agree, OUTPUT_TOLERANCE,
            "cfg.pf_cfg differs from the prefetch settings in force");
    persist(CHECK_PF_DISABLE, 32'(cfg_bus.pf_disable) === model_pf_disable, 1,
            "cfg.pf_disable differs from PF_DISABLE");
    if (cfg_bus.part_change !== (cfg_bus.part_change & cfg_bus.epoch_pulse)) begin
      tb_error($sformatf(
               "cycle %0d: cfg.part_change %b without epoch_pulse %b",
               cycle,
               cfg_bus.part_change,
               cfg_bus.epoch_pulse
               ));
    end
    persist(CHECK_PART_EN, cfg_bus.part_en === model_part_en, 1,
            "cfg.part_en differs from CTRL.PART_EN");

    agree = 1'b1;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned index = 0; index < QOS_MAP_ENTRIES; index++) begin
        agree &= (cfg_bus.qos_map[port][index] === qos_entry(port, index));
      end
    end
    persist(CHECK_QOS, agree, 1, "cfg.qos_map differs from the QoS map registers");

    agree = 1'b1;
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      agree &= region_matches(cfg_bus.region[region], model_region_active[region]);
    end
    persist(CHECK_REGION, agree, OUTPUT_TOLERANCE,
            "cfg.region differs from the active region table");

    accept_expected = (&slice_init_done) && !model_remap_busy;
    persist(CHECK_ACCEPT, cfg_bus.accept === accept_expected, HOLD_TOLERANCE, $sformatf(
            "cfg.accept is %b, INIT_DONE and remap hold give %b", cfg_bus.accept, accept_expected));
    persist(CHECK_IRQ, irq === |(model_irq_status & model_irq_enable), OUTPUT_TOLERANCE,
            "irq differs from |(IRQ_STATUS & IRQ_ENABLE)");

    // Hold covers the whole remap until the new entry is in force
    if (model_remap_busy && cfg_bus.accept &&
        cycle > model_remap_start_cycle + HOLD_TOLERANCE) begin
      tb_error(
          $sformatf(
          "cycle %0d: cfg.accept high during the remap of region %0d", cycle, model_remap_region));
    end
    if (!model_remap_busy && cycle <= model_remap_done_cycle + QUIET_CYCLES && cfg_bus.accept &&
        !region_matches(
            cfg_bus.region[model_remap_applied], model_region_active[model_remap_applied]
        )) begin
      tb_error($sformatf(
               "cycle %0d: remap released before region %0d was applied", cycle, model_remap_applied
               ));
    end
  endfunction

  // ==========================================================================
  // Monitor: APB transfers
  // ==========================================================================

  function automatic void apb_step();
    register_t        target;
    logic             secure;
    logic             error_expected;
    logic      [31:0] value;
    logic      [31:0] compare;

    if (!(psel && penable)) return;
    if (pready !== 1'b1) begin
      tb_error($sformatf("cycle %0d: PREADY low in an access phase at %04h", cycle, paddr));
      return;
    end
    target         = decode(paddr);
    secure         = !pprot[1];
    error_expected = expect_error(target, pwrite, secure);
    if (pslverr !== error_expected) begin
      tb_error($sformatf(
               "cycle %0d: %s of %04h (%s) gave PSLVERR %b, expected %b",
               cycle,
               pwrite ? "write" : "read",
               paddr,
               secure ? "secure" : "non-secure",
               pslverr,
               error_expected
               ));
    end
    if (error_expected) refusals_checked++;

    if (!pwrite) begin
      if (error_expected) begin
        value   = '0;
        compare = '1;
      end else begin
        model_read(target, value, compare);
      end
      reads_checked++;
      if ((prdata & compare) !== (value & compare)) begin
        tb_error($sformatf(
                 "cycle %0d: read of %04h (%s) returned %08h, expected %08h (compared bits %08h)",
                 cycle,
                 paddr,
                 target.kind.name(),
                 prdata,
                 value,
                 compare
                 ));
      end
    end else if (!error_expected) begin
      model_write(target, pwdata, pstrb);
    end
  endfunction

  // ==========================================================================
  // Monitor: slice events and handshake inputs
  // ==========================================================================

  function automatic logic [31:0] saturate(logic [31:0] value, int unsigned amount);
    longint unsigned sum = longint'(value) + amount;
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  function automatic void input_step();

    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      if (count_evt[slice].valid) begin
        last_event = cycle;
        if (count_evt[slice].hit) begin
          model_counter[count_evt[slice].part][COUNT_HIT] =
              saturate(model_counter[count_evt[slice].part][COUNT_HIT], 1);
        end
        if (count_evt[slice].miss) begin
          model_counter[count_evt[slice].part][COUNT_MISS] =
              saturate(model_counter[count_evt[slice].part][COUNT_MISS], 1);
        end
        if (count_evt[slice].bypass) begin
          model_counter[count_evt[slice].part][COUNT_BYPASS] =
              saturate(model_counter[count_evt[slice].part][COUNT_BYPASS], 1);
        end
        if (count_evt[slice].prot_overflow) begin
          model_counter[count_evt[slice].part][COUNT_PROT_OVERFLOW] =
              saturate(model_counter[count_evt[slice].part][COUNT_PROT_OVERFLOW], 1);
        end
      end
    end

    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned source = 0; source < ERR_SOURCES; source++) begin
        mnd_err_evt_t record;
        record = err_source[slice][source];
        if (record.valid) begin
          last_event = cycle;
          case (record.kind)
            ERR_DATA_CORR, ERR_TAG_CORR: begin
              model_counter[record.part][COUNT_ERR_CORR] =
                  saturate(model_counter[record.part][COUNT_ERR_CORR], 1);
            end
            ERR_DATA_UNCORR_CLEAN, ERR_DATA_UNCORR_DIRTY, ERR_TAG_UNCORR: begin
              model_counter[record.part][COUNT_ERR_UNCORR] =
                  saturate(model_counter[record.part][COUNT_ERR_UNCORR], 1);
            end
            default: ;
          endcase
          case (record.kind)
            ERR_DATA_UNCORR_DIRTY, ERR_TAG_UNCORR, ERR_POISON_ENTER: begin
              model_irq_status |= 5'(h("MND_IRQ_ERR_UNCORR"));
            end
            ERR_WB_RESP, ERR_MERGE_LOST: model_irq_status |= 5'(h("MND_IRQ_LOST_DATA"));
            ERR_POISON_FULL: model_irq_status |= 5'(h("MND_IRQ_POISON_FULL"));
            default: ;
          endcase
          if (model_err_valid) begin
            model_err_overflow = 1'b1;
          end else begin
            model_err_valid  = 1'b1;
            model_err_ever   = 1'b1;
            model_err_record = record;
            model_err_slice  = SLICE_W'(slice);
          end
        end
      end
    end

    // Memory ports after the slices, lowest port first, each with one or two
    // errors
    for (int unsigned port = 0; port < NUM_MEM_PORTS; port++) begin
      if (mem_err[port].valid) begin
        last_event = cycle;
        model_irq_status |= 5'(h("MND_IRQ_MEM_RESP"));
        for (int unsigned error = 0; error < (mem_err[port].several ? 2 : 1); error++) begin
          if (model_err_valid) begin
            model_err_overflow = 1'b1;
          end else begin
            model_err_valid = 1'b1;
            model_err_ever = 1'b1;
            model_err_record = '0;
            model_err_record.valid = 1'b1;
            model_err_record.kind = ERR_MEM_RESP;
            model_err_slice = mem_err[port].slice;
          end
        end
      end
    end

    pf_count_step();

    if (|slice_poison_full) begin
      model_irq_status |= 5'(h("MND_IRQ_POISON_FULL"));
      last_poison = cycle;
    end
    if (slice_poison_full != poison_full_previous) last_poison = cycle;
    if (slice_init_done != init_previous) last_init_change = cycle;
    if (old_gen_busy != busy_previous) last_drain_change = cycle;
    // The prefetch flags show the previous cycle and are not used in the cycle
    // after a toggle, so DRAIN_BUSY follows a prefetch change within a few
    // cycles
    pf_old_now = flight_old(cycle, cfg_bus.gen);
    if (pf_old_now != pf_old_previous || cfg_bus.gen !== gen_previous) last_drain_change = cycle;
    if (maint_busy != maint_busy_previous) last_maint_activity = cycle;

    if (maint_done) begin
      last_maint_activity = cycle;
      if (!model_engine_busy) begin
        tb_error($sformatf("cycle %0d: testbench engine finished with no operation", cycle));
      end
      if (model_engine_user) model_irq_status |= 5'(h("MND_IRQ_MAINT_DONE"));
      model_engine_busy   = 1'b0;
      model_engine_user   = 1'b0;
      model_maint_running = model_maint_due;
    end

    if (remap_clean_done) begin
      last_remap_activity = cycle;
      if (!model_remap_busy || !model_remap_cleaning) begin
        tb_error($sformatf("cycle %0d: testbench clean step finished with no remap", cycle));
      end else begin
        // The entry applied is the one the clean step walked, unless a
        // poison table holds a line of either range in the done cycle
        model_remap_refused = poisoned_in(model_region_active[model_remap_region]) ||
            poisoned_in(model_remap_entry);
        if (!model_remap_refused) model_region_active[model_remap_region] = model_remap_entry;
        model_remap_busy = 1'b0;
        model_remap_cleaning = 1'b0;
        model_remap_done_cycle = cycle;
        model_remap_applied = model_remap_region;
      end
    end
  endfunction

  // Every prefetch event of the cycle counts once for its partition
  function automatic void pf_count(mnd_pf_evt_t record, int unsigned counter);
    if (!record.valid) return;
    last_pf_event = cycle;
    model_pf_counter[record.part][counter] = saturate(model_pf_counter[record.part][counter], 1);
  endfunction

  function automatic void pf_count_step();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      pf_count(router_pf_issue[port], PF_ISSUED);
      pf_count(router_pf_drop[port], PF_DROPPED);
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      pf_count(slice_pf_timeout[slice], PF_DROPPED);
      case (slice_pf[slice].kind)
        PF_EVT_PRESENT: pf_count(slice_pf[slice], PF_PRESENT);
        PF_EVT_FILLED: pf_count(slice_pf[slice], PF_FILLED);
        PF_EVT_DROPPED: pf_count(slice_pf[slice], PF_DROPPED);
        PF_EVT_USEFUL_HIT, PF_EVT_USEFUL_MERGE: pf_count(slice_pf[slice], PF_USEFUL);
        default: begin
          if (slice_pf[slice].valid) begin
            tb_error($sformatf(
                     "cycle %0d: testbench drove slice prefetch kind %s",
                     cycle,
                     slice_pf[slice].kind.name()
                     ));
          end
        end
      endcase
    end
  endfunction

  function automatic bit poisoned_in(mnd_region_t entry);
    if (!entry.enable) return 1'b0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned item = 0; item < POISON_ENTRIES; item++) begin
        if (poison_valid[slice][item] && poison_line[slice][item] >> 6 >= entry.base &&
            poison_line[slice][item] >> 6 <= entry.limit) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Monitor: events produced by the register file
  // ==========================================================================

  function automatic bit drained();
    return busy_previous == '0 || busy_before_previous == '0;
  endfunction

  function automatic void boundary(int unsigned part);
    longint expected;
    bit     on_time;
    bit     changed;
    bit     old_timer = 1'b0;
    boundaries_seen++;
    // An expiry of the old timer may land on the edge where a timer write
    // takes effect
    if (advance_due[part] > 0) begin
      advance_due[part]--;
    end else if (timer_from_write[part] && cycle <= timer_write_cycle[part] + 1 &&
                 timer_before_write[part] != 0 &&
                 cycle == reference_before_write[part] + longint'(timer_before_write[part])) begin
      old_timer = 1'b1;
      reference_before_write[part] = cycle;
    end else if (model_timer[part] != 0) begin
      expected = timer_reference[part] + longint'(model_timer[part]);
      if (timer_from_write[part]) begin
        on_time = (cycle + TIMER_WRITE_SLACK >= expected) &&
            (cycle <= expected + TIMER_WRITE_SLACK);
      end else begin
        on_time = (cycle == expected);
      end
      if (!on_time) begin
        tb_error($sformatf(
                 "cycle %0d: timer boundary of partition %0d, expected at %0d (EPOCH_TIMER %0d)",
                 cycle,
                 part,
                 expected,
                 model_timer[part]
                 ));
      end
    end else begin
      tb_error(
          $sformatf(
          "cycle %0d: epoch_pulse[%0d] with no EPOCH_ADVANCE write and the timer off", cycle, part
          ));
    end
    if (!old_timer) begin
      timer_reference[part]  = cycle;
      timer_from_write[part] = 1'b0;
    end
    last_pulse[part] = cycle;
    model_epoch[part]++;

    // A commit that changes any field in force, the prefetcher's included,
    // starts a generation and pulses part_change with the boundary
    changed = 1'b0;
    if (commit_before[part]) begin
      if (shadow_mask_before[part] != model_active_mask[part] ||
          shadow_policy_before[part] != model_active_policy[part] ||
          prefetch_in_force(
              shadow_prefetch_before[part]
          ) != model_active_prefetch[part]) begin
        generation_change();
        changed = 1'b1;
      end
      if ((model_active_mask[part] & ~shadow_mask_before[part]) != 0) model_reclaim_waiting = 1'b1;
      model_active_mask[part]     = shadow_mask_before[part];
      model_active_policy[part]   = shadow_policy_before[part];
      model_active_prefetch[part] = prefetch_in_force(shadow_prefetch_before[part]);
    end
    // A COMMIT write in the boundary's cycle stays for the next boundary
    model_commit[part] = commit_written[part];
    if (cfg_bus.part_change[part] !== changed) begin
      tb_error($sformatf(
               "cycle %0d: cfg.part_change[%0d] is %b with the boundary, expected %b",
               cycle,
               part,
               cfg_bus.part_change[part],
               changed
               ));
    end
  endfunction

  function automatic void toggle();
    toggles_seen++;
    if (!model_gen_pending) begin
      tb_error($sformatf("cycle %0d: cfg.gen toggled with no change pending", cycle));
    end else if (!drained()) begin
      tb_error($sformatf("cycle %0d: cfg.gen toggled while old_gen_busy was high", cycle));
    end else if (flight_old(cycle, gen_previous)) begin
      tb_error(
          $sformatf(
          "cycle %0d: cfg.gen toggled with a prefetch of two generations back still held", cycle));
    end
    model_gen         = cfg_bus.gen;
    model_gen_pending = 1'b0;
    last_gen_toggle   = cycle;
    gen_wait          = 0;
    if (model_remap_busy) model_remap_toggled = 1'b1;
    if (model_reclaim_waiting) begin
      model_reclaim_due     = 1'b1;
      model_reclaim_waiting = 1'b0;
      model_reclaim_drained = 1'b0;
    end
  endfunction

  function automatic void maint_started();
    mnd_maint_cmd_t expected;
    maint_starts_seen++;
    last_maint_activity = cycle;
    if (model_engine_busy) begin
      tb_error($sformatf("cycle %0d: maint_start while the engine is busy", cycle));
    end
    if (maint_cmd.kind == MAINT_RECLAIM) begin
      reclaims_seen++;
      // The walk acts on the masks now active, so every reduction it meets
      // must have had its generation toggle and a drain after it.
      if (model_reclaim_waiting) begin
        tb_error($sformatf(
                 "cycle %0d: reclaim walk while a reduction waits for its generation (busy %b)",
                 cycle,
                 model_gen,
                 old_gen_busy
                 ));
      end else if (!model_reclaim_due) begin
        tb_error($sformatf("cycle %0d: reclaim walk with no mask reduction or PART_EN rise", cycle
                 ));
      end else if (!model_reclaim_drained || model_reclaim_drained_cycle >= cycle) begin
        tb_error($sformatf(
                 "cycle %0d: reclaim walk before the ports drained (busy %b)", cycle, old_gen_busy
                 ));
      end
      model_reclaim_due = 1'b0;
      model_engine_busy = 1'b1;
      model_engine_user = 1'b0;
      return;
    end

    if (!model_maint_due) begin
      tb_error($sformatf("cycle %0d: maint_start with no MAINT_CTRL.START", cycle));
    end else begin
      expected = model_maint_expected;
      if (maint_cmd.op != expected.op || maint_cmd.kind != expected.kind) begin
        tb_error($sformatf(
                 "cycle %0d: maintenance op/kind %0d/%0d, expected %0d/%0d",
                 cycle,
                 maint_cmd.op,
                 maint_cmd.kind,
                 expected.op,
                 expected.kind
                 ));
      end
      case (expected.kind)
        MAINT_BY_RANGE: begin
          if (maint_cmd.base != expected.base || maint_cmd.limit != expected.limit) begin
            tb_error($sformatf(
                     "cycle %0d: maintenance range %h..%h, expected %h..%h",
                     cycle,
                     maint_cmd.base,
                     maint_cmd.limit,
                     expected.base,
                     expected.limit
                     ));
          end
        end
        MAINT_BY_PART: begin
          if (maint_cmd.part != expected.part) begin
            tb_error($sformatf(
                     "cycle %0d: maintenance partition %0d, expected %0d",
                     cycle,
                     maint_cmd.part,
                     expected.part
                     ));
          end
        end
        MAINT_BY_SET_WAY: begin
          if (maint_cmd.set != expected.set || maint_cmd.way != expected.way ||
              maint_slice != model_maint_expected_slice) begin
            tb_error($sformatf(
                     "cycle %0d: maintenance slice/set/way %0d/%0d/%0d, expected %0d/%0d/%0d",
                     cycle,
                     maint_slice,
                     maint_cmd.set,
                     maint_cmd.way,
                     model_maint_expected_slice,
                     expected.set,
                     expected.way
                     ));
          end
        end
        default: ;
      endcase
    end
    model_maint_due   = 1'b0;
    model_engine_busy = 1'b1;
    model_engine_user = 1'b1;
  endfunction

  function automatic void clean_started();
    mnd_region_t old_entry;
    mnd_region_t new_entry;
    cleans_seen++;
    if (!model_remap_busy) begin
      tb_error($sformatf("cycle %0d: remap_clean_start with no remap running", cycle));
      return;
    end
    if (!model_remap_toggled) begin
      tb_error($sformatf("cycle %0d: remap clean step before the new admission generation", cycle));
    end
    if (!model_remap_drained || model_remap_drained_cycle >= cycle) begin
      tb_error($sformatf("cycle %0d: remap clean step before the ports drained", cycle));
    end
    if (model_engine_busy || model_maint_running) begin
      tb_error($sformatf("cycle %0d: remap clean step while a maintenance operation runs", cycle));
    end
    old_entry = model_region_active[model_remap_region];
    new_entry = region_entry(
        model_region_start[model_remap_region],
        model_region_limit[model_remap_region],
        model_region_ctrl[model_remap_region]
    );
    if (remap_old_enable !== old_entry.enable ||
        (old_entry.enable &&
         (remap_old_base !== old_entry.base || remap_old_limit !== old_entry.limit))) begin
      tb_error($sformatf(
               "cycle %0d: remap old range %b %h..%h, expected %b %h..%h",
               cycle,
               remap_old_enable,
               remap_old_base,
               remap_old_limit,
               old_entry.enable,
               old_entry.base,
               old_entry.limit
               ));
    end
    if (remap_new_enable !== new_entry.enable ||
        (new_entry.enable &&
         (remap_new_base !== new_entry.base || remap_new_limit !== new_entry.limit))) begin
      tb_error($sformatf(
               "cycle %0d: remap new range %b %h..%h, expected %b %h..%h",
               cycle,
               remap_new_enable,
               remap_new_base,
               remap_new_limit,
               new_entry.enable,
               new_entry.base,
               new_entry.limit
               ));
    end
    model_remap_entry    = new_entry;
    model_remap_cleaning = 1'b1;
  endfunction

  function automatic void event_step();
    if (maint_start && !maint_start_previous) maint_started();
    if (remap_clean_start && !clean_start_previous) clean_started();
    if (model_reclaim_due && !model_reclaim_drained && old_gen_busy == '0 && !pf_old_now) begin
      model_reclaim_drained       = 1'b1;
      model_reclaim_drained_cycle = cycle;
    end
    if (model_remap_busy && model_remap_toggled && !model_remap_drained && old_gen_busy == '0 &&
        !pf_old_now) begin
      model_remap_drained       = 1'b1;
      model_remap_drained_cycle = cycle;
    end
  endfunction

  // ==========================================================================
  // Monitor: deadlines
  // ==========================================================================

  function automatic void deadline_step();
    longint expected;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      if (advance_due[part] > 0 && cycle > advance_deadline[part]) begin
        tb_error($sformatf(
                 "cycle %0d: no epoch boundary of partition %0d after EPOCH_ADVANCE", cycle, part));
        advance_due[part] = 0;
      end
      if (model_timer[part] != 0) begin
        expected = timer_reference[part] + longint'(model_timer[part]);
        if (timer_from_write[part]) expected += TIMER_WRITE_SLACK;
        if (cycle > expected) begin
          tb_error($sformatf(
                   "cycle %0d: partition %0d missed its timer boundary (EPOCH_TIMER %0d)",
                   cycle,
                   part,
                   model_timer[part]
                   ));
          timer_reference[part]  = cycle;
          timer_from_write[part] = 1'b0;
        end
      end
    end

    if (model_gen_pending && old_gen_busy == '0 && !pf_old_now) begin
      gen_wait++;
      if (gen_wait == GEN_TOLERANCE + 1) begin
        tb_error($sformatf(
                 "cycle %0d: cfg.gen did not toggle after a change with the ports drained", cycle));
      end
    end else begin
      gen_wait = 0;
    end

    if (model_maint_due && cycle > model_maint_due_cycle + START_DEADLINE) begin
      tb_error($sformatf("cycle %0d: no maint_start after MAINT_CTRL.START", cycle));
      model_maint_due     = 1'b0;
      model_maint_running = 1'b0;
    end

    // Only the register file sees old_gen_busy, so it starts the reclaim
    // walk that follows a mask reduction or a PART_EN rise.
    if (model_reclaim_due && !model_reclaim_waiting && !model_gen_pending && old_gen_busy == '0 &&
        !pf_old_now && !model_engine_busy && !model_maint_running && !model_remap_busy) begin
      reclaim_wait++;
      if (reclaim_wait == RECLAIM_DEADLINE + 1) begin
        tb_error($sformatf(
                 "cycle %0d: no reclaim walk after a mask reduction or PART_EN rise", cycle));
        model_reclaim_due = 1'b0;
      end
    end else begin
      reclaim_wait = 0;
    end

    if (model_remap_busy && model_remap_drained && !model_remap_cleaning &&
        !model_engine_busy && !model_maint_running) begin
      clean_wait++;
      if (clean_wait == CLEAN_DEADLINE + 1) begin
        tb_error($sformatf("cycle %0d: remap clean step did not start after the drain", cycle));
      end
    end else begin
      clean_wait = 0;
    end
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================

  function automatic void sample_previous();
    busy_before_previous = busy_previous;
    busy_previous        = old_gen_busy;
    pf_old_previous      = pf_old_now;
    init_previous        = slice_init_done;
    poison_full_previous = slice_poison_full;
    gen_previous         = cfg_bus.gen;
    maint_start_previous = maint_start;
    clean_start_previous = remap_clean_start;
    maint_busy_previous  = maint_busy;
  endfunction

  // Cycle k is checked at the edge that ends it. Its outputs are compared
  // with the model as it stood after cycle k-1, and then the transfer, the
  // inputs and the register file events of cycle k update the model.
  always @(posedge agent_clk) begin
    logic [ NUM_PORTS-1:0][1:0] port_flags;
    logic [           1:0]      router_flags;
    logic [NUM_SLICES-1:0][1:0] slice_flags;
    cycle = ($time + 5) / 10;
    if (first_sample) begin
      first_sample = 1'b0;
    end else if (!reset_previous) begin
      check_reset_outputs();
    end else begin
      check_outputs();
    end

    if (!rst_n) begin
      model_reset();
      reset_previous = 1'b0;
    end else begin
      reset_previous = 1'b1;
      // A toggle seen now was made at the edge before, ahead of a write
      // whose access phase is in this cycle
      if (cfg_bus.gen !== gen_previous) toggle();
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        if (cfg_bus.epoch_pulse[part]) boundary(part);
      end
      commit_before  = model_commit;
      commit_written = '0;
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        shadow_mask_before[part]     = model_shadow_mask[part];
        shadow_policy_before[part]   = model_shadow_policy[part];
        shadow_prefetch_before[part] = model_shadow_prefetch[part];
      end
      apb_step();
      input_step();
      event_step();
      deadline_step();
    end
    sample_previous();
    flight_step(cycle, port_flags, router_flags, slice_flags);
    flight_port_flags   <= port_flags;
    flight_router_flags <= router_flags;
    flight_slice_flags  <= slice_flags;
  end

  // ==========================================================================
  // Test steps: APB access
  // ==========================================================================

  function automatic logic [2:0] protection(bit secure);
    logic [2:0] value;
    value    = 3'($urandom());
    value[1] = !secure;
    return value;
  endfunction

  task automatic apb(input logic write, input logic [APB_ADDR_W-1:0] address,
                     input logic [31:0] data, input logic [3:0] strobes, input bit secure,
                     output logic [31:0] read_data);
    logic error;
    u_apb.transfer(write, address, data, write ? strobes : 4'b0000, protection(secure), read_data,
                   error);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                       input logic [3:0] strobes = 4'hF, input bit secure = 1'b1);
    logic [31:0] unused;
    apb(1'b1, address, data, strobes, secure, unused);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data,
                      input bit secure = 1'b1);
    apb(1'b0, address, '0, 4'h0, secure, data);
  endtask

  task automatic check_read(input logic [APB_ADDR_W-1:0] address, input bit secure = 1'b1);
    logic [31:0] unused;
    read(address, unused, secure);
  endtask

  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic settle();
    cycles(QUIET_CYCLES + 2);
  endtask

  function automatic bit is_mapped(int unsigned address);
    return decode(APB_ADDR_W'(address)).kind != REG_NONE;
  endfunction

  // Every mapped register, compared by the monitor
  task automatic read_all();
    settle();
    for (int unsigned address = 0; address < h("MND_APB_WINDOW"); address += 4) begin
      if (is_mapped(address)) check_read(APB_ADDR_W'(address));
    end
  endtask

  task automatic wait_engine_idle();
    int unsigned still = 0;
    for (int unsigned waited = 0; waited < WAIT_LIMIT && still < 12; waited++) begin
      @(posedge clk);
      still = (maint_busy || maint_start || model_maint_running) ? 0 : still + 1;
    end
    if (still < 12) tb_error("maintenance engine did not go idle");
  endtask

  task automatic wait_generation_settled();
    int unsigned still = 0;
    for (int unsigned waited = 0; waited < WAIT_LIMIT && still < 8; waited++) begin
      @(posedge clk);
      still = (model_gen_pending || old_gen_busy != '0 || pf_old_now) ? 0 : still + 1;
    end
    if (still < 8) tb_error("admission generation did not settle");
  endtask

  task automatic wait_remap_done();
    for (int unsigned waited = 0; waited < WAIT_LIMIT && model_remap_busy; waited++) @(posedge clk);
    if (model_remap_busy)
      tb_error($sformatf("remap of region %0d did not finish", model_remap_region));
    settle();
  endtask

  task automatic clear_events();
    mem_err_manual    <= '0;
    pf_issue_manual   <= '0;
    pf_drop_manual    <= '0;
    pf_slice_manual   <= '0;
    pf_timeout_manual <= '0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      count_manual[slice] <= '0;
      err_manual[slice]   <= '0;
      for (int unsigned source = 0; source < ERR_SOURCES - 1; source++) begin
        err_extra_manual[slice][source] <= '0;
      end
    end
  endtask

  // ==========================================================================
  // Test steps: reset
  // ==========================================================================

  task automatic enter_reset(input int unsigned length);
    @(posedge clk);
    rst_n           <= 1'b0;
    reset_noise     <= 1'b1;
    random_events   <= 1'b1;
    slice_init_done <= '0;
    random_error_percent = 30;
    repeat (length) begin
      @(posedge clk);
      slice_poison_full <= NUM_SLICES'($urandom());
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        for (int unsigned entry = 0; entry < POISON_ENTRIES; entry++) begin
          poison_valid[slice][entry] <= 1'($urandom());
          poison_line[slice][entry]  <= {$urandom(), $urandom()};
        end
      end
    end
  endtask

  // The first transfer has its setup phase in the first cycle the block is
  // out of reset.
  task automatic leave_reset();
    logic [31:0] data;
    port_loaded <= '0;
    maint_length = 4;
    clean_length = 4;
    @(posedge clk);
    rst_n             <= 1'b1;
    reset_noise       <= 1'b0;
    random_events     <= 1'b0;
    slice_poison_full <= '0;
    poison_valid      <= '0;
    poison_line       <= '0;
    clear_events();
    read(h("MND_ID"), data);
    if (data !== h("MND_ID_VALUE")) tb_error("ID read in the first cycle after reset failed");
    write(h("MND_IRQ_ENABLE"), $urandom());
    check_read(h("MND_IRQ_ENABLE"));
  endtask

  // Slices finish their sweeps one by one, and accept waits for the last
  task automatic finish_init();
    int unsigned order [NUM_SLICES];
    int unsigned swap;
    int unsigned other;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) order[slice] = slice;
    for (int unsigned slice = NUM_SLICES - 1; slice > 0; slice--) begin
      other        = $urandom_range(slice);
      swap         = order[slice];
      order[slice] = order[other];
      order[other] = swap;
    end
    for (int unsigned step = 0; step < NUM_SLICES; step++) begin
      settle();
      check_read(h("MND_STATUS"));
      @(posedge clk);
      slice_init_done[order[step]] <= 1'b1;
      cycles($urandom_range(3));
    end
    settle();
    check_read(h("MND_STATUS"));
  endtask

  // ==========================================================================
  // Test steps: address map sweeps
  // ==========================================================================

  task automatic sweep_reads(input bit secure);
    for (int unsigned address = 0; address < h("MND_APB_WINDOW"); address += 4) begin
      check_read(APB_ADDR_W'(address), secure);
    end
  endtask

  task automatic sweep_unmapped_reads();
    for (
        int unsigned address = h("MND_APB_WINDOW"); address < (1 << APB_ADDR_W); address += 4
    ) begin
      check_read(APB_ADDR_W'(address), $urandom_range(1));
    end
  endtask

  task automatic sweep_misaligned();
    for (int unsigned address = 0; address < h("MND_APB_WINDOW"); address += 4) begin
      for (int unsigned offset = 1; offset < 4; offset++) begin
        check_read(APB_ADDR_W'(address + offset));
        if (is_mapped(address)) write(APB_ADDR_W'(address + offset), '1);
      end
    end
    read_all();
  endtask

  task automatic sweep_unmapped_writes();
    for (int unsigned address = 0; address < (1 << APB_ADDR_W); address += 4) begin
      if (!is_mapped(address))
        write(APB_ADDR_W'(address), $urandom(), 4'($urandom()), $urandom_range(1));
    end
    read_all();
  endtask

  // Secure writes of read-only registers are refused
  task automatic sweep_read_only_writes();
    for (int unsigned address = 0; address < h("MND_APB_WINDOW"); address += 4) begin
      if (is_mapped(address) && is_read_only(decode(APB_ADDR_W'(address)).kind)) begin
        write(APB_ADDR_W'(address), $urandom());
        write(APB_ADDR_W'(address), '1);
        check_read(APB_ADDR_W'(address));
      end
    end
  endtask

  // Non-secure writes of every register are refused with no effect
  task automatic sweep_nonsecure_writes();
    for (int unsigned address = 0; address < h("MND_APB_WINDOW"); address += 4) begin
      if (is_mapped(address)) begin
        write(APB_ADDR_W'(address), ($urandom_range(1) == 1) ? '1 : $urandom(), 4'hF, 1'b0);
        write(APB_ADDR_W'(address), '1, 4'($urandom()), 1'b0);
      end
    end
    read_all();
  endtask

  // ==========================================================================
  // Test steps: read-write registers and byte strobes
  // ==========================================================================

  function automatic bit is_plain_rw(register_kind_e kind);
    case (kind)
      REG_CTRL, REG_IRQ_ENABLE, REG_MAINT_CTRL, REG_MAINT_BASE_LO, REG_MAINT_BASE_HI,
      REG_MAINT_LIMIT_LO, REG_MAINT_LIMIT_HI, REG_MAINT_SEL, REG_WAY_MASK, REG_POLICY,
      REG_EPOCH_TIMER, REG_QOS_MAP, REG_REGION_START, REG_REGION_LIMIT, REG_REGION_CTRL,
      REG_PF_DISABLE, REG_PREFETCH:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Values that start nothing, with no START bit and timers too long to expire
  function automatic logic [31:0] harmless(register_kind_e kind, logic [31:0] value);
    if (kind == REG_MAINT_CTRL) value &= ~h("MND_MAINT_CTRL_START");
    if (kind == REG_EPOCH_TIMER) value[31:24] = 8'($urandom_range(255, 1));
    return value;
  endfunction

  task automatic sweep_read_write();
    register_t target;
    for (int unsigned address = 0; address < h("MND_APB_WINDOW"); address += 4) begin
      target = decode(APB_ADDR_W'(address));
      if (is_plain_rw(target.kind)) begin
        write(APB_ADDR_W'(address), harmless(target.kind, '1));
        check_read(APB_ADDR_W'(address));
        write(APB_ADDR_W'(address), harmless(target.kind, '0));
        check_read(APB_ADDR_W'(address));
        repeat (3) begin
          write(APB_ADDR_W'(address), harmless(target.kind, $urandom()));
          check_read(APB_ADDR_W'(address));
          write(APB_ADDR_W'(address), harmless(target.kind, $urandom()), 4'($urandom()));
          check_read(APB_ADDR_W'(address));
        end
        if (target.kind == REG_EPOCH_TIMER) write(APB_ADDR_W'(address), '0);
      end
    end
    wait_generation_settled();
    wait_engine_idle();
    read_all();
  endtask

  // ==========================================================================
  // Test steps: partition settings, epochs and commit
  // ==========================================================================

  function automatic logic [31:0] random_policy();
    logic [31:0] value = $urandom() & policy_mask();
    return value;
  endfunction

  task automatic write_shadow(input int unsigned part, input logic [31:0] mask,
                              input logic [31:0] policy);
    write(mnd_part_reg(part, h("MND_PART_WAY_MASK")), mask);
    write(mnd_part_reg(part, h("MND_PART_POLICY")), policy);
  endtask

  // DISTANCE over its whole field, with 0 and values above 32 often
  function automatic logic [31:0] random_prefetch();
    logic [31:0] distance;
    case ($urandom_range(
        3
    ))
      0: distance = 0;
      1: distance = $urandom_range(63, 33);
      default: distance = $urandom_range(32, 1);
    endcase
    return ($urandom_range(
        1
    ) ? h(
        "MND_PREFETCH_ENABLE"
    ) : 0) | (distance << h(
        "MND_PREFETCH_DISTANCE_SHIFT"
    )) | ($urandom() & ~prefetch_mask());
  endfunction

  task automatic write_prefetch(input int unsigned part, input logic [31:0] value);
    write(mnd_part_reg(part, h("MND_PART_PREFETCH")), value, 4'($urandom_range(15, 1)) | 4'h3);
  endtask

  task automatic read_partition(input int unsigned part);
    settle();
    check_read(mnd_part_reg(part, h("MND_PART_PREFETCH")));
    check_read(mnd_part_reg(part, h("MND_PART_ACTIVE_PREFETCH")));
    check_read(mnd_part_reg(part, h("MND_PART_WAY_MASK")));
    check_read(mnd_part_reg(part, h("MND_PART_POLICY")));
    check_read(mnd_part_reg(part, h("MND_PART_ACTIVE_WAY_MASK")));
    check_read(mnd_part_reg(part, h("MND_PART_ACTIVE_POLICY")));
    check_read(mnd_part_reg(part, h("MND_PART_EPOCH")));
    check_read(h("MND_COMMIT"));
  endtask

  task automatic test_epochs();
    logic [7:0] commit_bits;
    logic [7:0] advance_bits;

    // Shadow writes alone change nothing until a committed boundary
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      write_shadow(part, $urandom() & WAY_MASK_MASK, random_policy());
      write_prefetch(part, random_prefetch());
      read_partition(part);
    end
    write(h("MND_EPOCH_ADVANCE"), EPOCH_PARTITIONS);
    settle();
    for (int unsigned part = 0; part < NUM_PARTS; part++) read_partition(part);

    // Commit then advance, with partitions chosen at random
    repeat (12) begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        case ($urandom_range(
            3
        ))
          0: write_shadow(part, $urandom() & WAY_MASK_MASK, random_policy());
          1: write_shadow(part, model_active_mask[part], model_active_policy[part]);
          2:
          write_shadow(part, model_active_mask[part] & ($urandom() | $urandom()),
                       random_policy() | (3 << h("MND_POLICY_CLASS_SHIFT")));
          default: ;
        endcase
        // The prefetcher alone, often to a value that clamps to the one in force
        case ($urandom_range(
            3
        ))
          0: write_prefetch(part, random_prefetch());
          1: write_prefetch(part, model_active_prefetch[part]);
          2: begin
            if (field(
                    model_active_prefetch[part],
                    "MND_PREFETCH_DISTANCE_SHIFT",
                    "MND_PREFETCH_DISTANCE_MASK"
                ) == h(
                    "MND_PREFETCH_DISTANCE_MAX"
                )) begin
              write_prefetch(part, (model_active_prefetch[part] & h("MND_PREFETCH_ENABLE"
                             )) | ($urandom_range(63, 33) << h("MND_PREFETCH_DISTANCE_SHIFT")));
            end else if (field(
                    model_active_prefetch[part],
                    "MND_PREFETCH_DISTANCE_SHIFT",
                    "MND_PREFETCH_DISTANCE_MASK"
                ) == 1) begin
              write_prefetch(part, model_active_prefetch[part] & h("MND_PREFETCH_ENABLE"));
            end
          end
          default: ;
        endcase
      end
      commit_bits = 8'($urandom());
      write(h("MND_COMMIT"), 32'(commit_bits) & 32'h0000_0055);
      write(h("MND_COMMIT"), 32'(commit_bits) & 32'h0000_00AA);
      write(h("MND_COMMIT"), 32'h0);
      check_read(h("MND_COMMIT"));
      cycles($urandom_range(20));
      check_read(h("MND_COMMIT"));
      advance_bits = 8'($urandom());
      write(h("MND_EPOCH_ADVANCE"), 32'(advance_bits) | ($urandom() & 32'hFFFF_FF00));
      settle();
      check_read(h("MND_COMMIT"));
      check_read(h("MND_EPOCH_ADVANCE"));
      for (int unsigned part = 0; part < NUM_PARTS; part++) read_partition(part);
      wait_generation_settled();
      wait_engine_idle();
    end

    // Every partition committed and advanced in one write
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      write_shadow(part, $urandom() & WAY_MASK_MASK, random_policy());
      write_prefetch(part, random_prefetch());
    end
    write(h("MND_COMMIT"), EPOCH_PARTITIONS);
    write(h("MND_EPOCH_ADVANCE"), EPOCH_PARTITIONS);
    wait_generation_settled();
    wait_engine_idle();
    for (int unsigned part = 0; part < NUM_PARTS; part++) read_partition(part);
  endtask

  // ==========================================================================
  // Test steps: epoch timers
  // ==========================================================================

  task automatic wait_pulse_count(input int unsigned part, input int unsigned count);
    int unsigned seen = 0;
    for (int unsigned waited = 0; waited < WAIT_LIMIT * 4 && seen < count; waited++) begin
      @(posedge clk);
      if (cfg_bus.epoch_pulse[part]) seen++;
    end
    if (seen < count)
      tb_error($sformatf("partition %0d: %0d of %0d timer boundaries", part, seen, count));
  endtask

  task automatic test_timers();
    int unsigned first;
    int unsigned second;
    int unsigned period;
    longint      target;

    first  = $urandom_range(NUM_PARTS - 1);
    second = (first + 1 + $urandom_range(NUM_PARTS - 2)) % NUM_PARTS;
    period = 37;

    // Two partitions with their own periods
    write(mnd_part_reg(first, h("MND_PART_EPOCH_TIMER")), period);
    write(mnd_part_reg(second, h("MND_PART_EPOCH_TIMER")), 3);
    wait_pulse_count(first, 4);
    check_read(mnd_part_reg(first, h("MND_PART_EPOCH_TIMER")));

    // A commit applies at the next expiry
    write_shadow(first, $urandom() & WAY_MASK_MASK, random_policy());
    write(h("MND_COMMIT"), 1 << first);
    check_read(h("MND_COMMIT"));
    wait_pulse_count(first, 2);
    wait_generation_settled();

    // An EPOCH_ADVANCE boundary restarts the count
    repeat (3) begin
      wait_pulse_count(first, 1);
      target = last_pulse[first] + period / 2 - 2;
      while (cycle < target) @(posedge clk);
      write(h("MND_EPOCH_ADVANCE"), 1 << first);
      wait_pulse_count(first, 2);
    end
    write(mnd_part_reg(second, h("MND_PART_EPOCH_TIMER")), 0);
    write(mnd_part_reg(first, h("MND_PART_EPOCH_TIMER")), 0);
    cycles(period + 4);
    wait_engine_idle();
    read_all();

    // A boundary every cycle, past the 16-bit wrap of EPOCH
    write(mnd_part_reg(second, h("MND_PART_EPOCH_TIMER")), 1);
    cycles(65536 + $urandom_range(200));
    write(mnd_part_reg(second, h("MND_PART_EPOCH_TIMER")), 0);
    cycles(8);
    read_partition(second);
    if (model_epoch[second] > 16'd400) begin
      tb_error($sformatf(
               "EPOCH of partition %0d did not wrap (model %0d)", second, model_epoch[second]));
    end
  endtask

  // ==========================================================================
  // Test steps: admission generation and drain
  // ==========================================================================

  task automatic load_ports(input int unsigned shortest, input int unsigned longest);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      drain_length[port] = $urandom_range(longest, shortest);
    end
    port_loaded <= '1;
  endtask

  task automatic committed_change(input int unsigned part);
    logic [31:0] mask;
    mask = model_active_mask[part] ^ (1 << $urandom_range(15));
    write_shadow(part, mask, model_active_policy[part]);
    write(h("MND_COMMIT"), 1 << part);
    write(h("MND_EPOCH_ADVANCE"), 1 << part);
  endtask

  task automatic test_generation();
    longint unsigned        toggles_before;
    logic            [31:0] status;
    logic            [31:0] prefetch_steps [4];
    // From ENABLE with DISTANCE 32, each step changes one prefetch field in force
    prefetch_steps = '{
        (63 << h("MND_PREFETCH_DISTANCE_SHIFT")),
        0,
        (7 << h("MND_PREFETCH_DISTANCE_SHIFT")),
        (7 << h("MND_PREFETCH_DISTANCE_SHIFT")) | h("MND_PREFETCH_ENABLE")
    };

    wait_generation_settled();
    wait_engine_idle();

    // A commit that changes nothing starts no generation, also when DISTANCE
    // is written as a value that acts as the one in force
    write_shadow(3, model_active_mask[3], model_active_policy[3]);
    write_prefetch(3, model_active_prefetch[3]);
    write(h("MND_COMMIT"), 1 << 3);
    toggles_before = toggles_seen;
    write(h("MND_EPOCH_ADVANCE"), 1 << 3);
    cycles(20);
    if (toggles_seen != toggles_before) tb_error("unchanged commit toggled cfg.gen");
    write_prefetch(3, h("MND_PREFETCH_ENABLE") | (32 << h("MND_PREFETCH_DISTANCE_SHIFT")));
    write(h("MND_COMMIT"), 1 << 3);
    write(h("MND_EPOCH_ADVANCE"), 1 << 3);
    wait_generation_settled();
    toggles_before = toggles_seen;
    write_prefetch(3, h("MND_PREFETCH_ENABLE") | (63 << h("MND_PREFETCH_DISTANCE_SHIFT")));
    write(h("MND_COMMIT"), 1 << 3);
    write(h("MND_EPOCH_ADVANCE"), 1 << 3);
    cycles(20);
    read_partition(3);
    if (toggles_seen != toggles_before) tb_error("commit of DISTANCE 63 over 32 toggled cfg.gen");

    // A commit that changes the prefetcher alone starts a generation
    foreach (prefetch_steps[step]) begin
      toggles_before = toggles_seen;
      write_prefetch(3, prefetch_steps[step]);
      write(h("MND_COMMIT"), 1 << 3);
      write(h("MND_EPOCH_ADVANCE"), 1 << 3);
      wait_generation_settled();
      read_partition(3);
      if (toggles_seen != toggles_before + 1) begin
        tb_error($sformatf(
                 "commit of PREFETCH %08h alone did not toggle cfg.gen once", prefetch_steps[step]
                 ));
      end
    end

    // A PART_EN change flips at once, then the ports drain the old generation
    load_ports(120, 200);
    toggles_before = toggles_seen;
    write(h("MND_CTRL"), model_part_en ? 0 : h("MND_CTRL_PART_EN"));
    cycles(QUIET_CYCLES + 2);
    check_read(h("MND_STATUS"));
    if (toggles_seen != toggles_before + 1) tb_error("PART_EN change did not toggle cfg.gen");

    // Changes during the drain wait for it, and merge into one flip
    committed_change(5);
    cycles(4);
    committed_change(6);
    check_read(h("MND_STATUS"));
    write(h("MND_CTRL"), model_part_en ? 0 : h("MND_CTRL_PART_EN"));
    if (toggles_seen != toggles_before + 1) tb_error("cfg.gen toggled during the drain");
    for (
        int unsigned waited = 0; waited < WAIT_LIMIT && toggles_seen < toggles_before + 2; waited++
    ) begin
      @(posedge clk);
    end
    if (toggles_seen != toggles_before + 2) tb_error("deferred change did not toggle cfg.gen once");
    settle();
    check_read(h("MND_STATUS"));

    // Unloaded ports finish the last drain
    port_loaded <= '0;
    wait_generation_settled();
    wait_engine_idle();
    settle();
    read(h("MND_STATUS"), status);
    if ((status & h("MND_STATUS_DRAIN_BUSY")) != 0) tb_error("DRAIN_BUSY stayed high");
    for (int unsigned part = 0; part < NUM_PARTS; part++) read_partition(part);
  endtask

  // ==========================================================================
  // Test steps: prefetches of the previous generation
  // ==========================================================================

  // The monitor checks every toggle against the prefetches held, and the
  // deadline check that a toggle comes once they are gone
  task automatic test_prefetch_drain();
    logic [31:0] status;
    wait_generation_settled();
    wait_engine_idle();

    // Short prefetches, changes back to back, so that a prefetch is often
    // stamped in the cycle before a toggle
    pf_stamp_percent = 50;
    pf_longest       = 3;
    pf_load <= 1'b1;
    repeat (60) begin
      write(h("MND_CTRL"), model_part_en ? 0 : h("MND_CTRL_PART_EN"));
      cycles($urandom_range(2));
      if ($urandom_range(3) == 0) check_read(h("MND_STATUS"));
    end
    wait_engine_idle();

    // Long prefetches hold the toggle and DRAIN_BUSY
    pf_longest = 80;
    repeat (8) begin
      pf_stamp_percent = $urandom_range(30, 2);
      write(h("MND_CTRL"), model_part_en ? 0 : h("MND_CTRL_PART_EN"));
      repeat (10) begin
        cycles($urandom_range(20));
        check_read(h("MND_STATUS"));
      end
      committed_change($urandom_range(NUM_PARTS - 1));
      cycles($urandom_range(40));
    end

    // Loaded ports and prefetches together, and a remap and reclaim walk
    load_ports(10, 60);
    pf_longest = 20;
    committed_change($urandom_range(NUM_PARTS - 1));
    write(h("MND_CTRL"), model_part_en ? 0 : h("MND_CTRL_PART_EN"));
    cycles(30);
    port_loaded <= '0;
    remap($urandom_range(NUM_REGIONS - 1), 1'b1, 1'b1);
    if (!model_part_en) write(h("MND_CTRL"), h("MND_CTRL_PART_EN"));
    cycles(50);
    pf_load <= 1'b0;
    wait_generation_settled();
    wait_engine_idle();
    settle();
    read(h("MND_STATUS"), status);
    if ((status & h("MND_STATUS_DRAIN_BUSY")) != 0) tb_error("DRAIN_BUSY stayed high");
    read_all();
    $display("prefetches stamped: %0d", flights_stamped);
  endtask

  // ==========================================================================
  // Test steps: QoS maps
  // ==========================================================================

  task automatic test_qos_maps();
    int unsigned index;
    int unsigned partition_id;
    int unsigned qos;
    int unsigned entry;
    logic [31:0] word;
    logic [31:0] address;

    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned word_index = 0; word_index < 16; word_index++) begin
        write(h("MND_QOS_MAP_BASE") + port * h("MND_QOS_MAP_PORT_STRIDE") + 4 * word_index,
              $urandom());
      end
    end

    // Single entries through the header's index macros
    repeat (200) begin
      int unsigned port = $urandom_range(NUM_PORTS - 1);
      partition_id = $urandom_range(7);
      qos          = $urandom_range(15);
      entry        = $urandom_range(NUM_PARTS - 1);
      index        = mnd_qos_map_index(partition_id, qos);
      address      = mnd_qos_map_reg(port, index);
      read(address, word);
      word &= ~(h("MND_QOS_MAP_ENTRY_MASK") << mnd_qos_map_shift(index));
      word |= entry << mnd_qos_map_shift(index);
      write(address, word);
      cycles(1);
      if (cfg_bus.qos_map[port][{PART_ID_W'(partition_id), QOS_W'(qos)}] !== PART_W'(entry)) begin
        tb_error($sformatf(
                 "port %0d: cfg.qos_map[{%0d, %0d}] is %0d, written %0d",
                 port,
                 partition_id,
                 qos,
                 cfg_bus.qos_map[port][{
                   PART_ID_W'(partition_id), QOS_W'(qos)
                 }],
                 entry
                 ));
      end
    end
    read_all();
  endtask

  // ==========================================================================
  // Test steps: region table and remap
  // ==========================================================================

  task automatic write_region_shadow(input int unsigned region, input bit enable);
    logic [31:0] start;
    logic [31:0] limit;
    logic [31:0] ctrl;
    start = $urandom() & h("MND_REGION_PAGE_MASK");
    limit = start + $urandom_range(4096);
    ctrl = (enable ? h("MND_REGION_CTRL_ENABLE") : 0) |
        ($urandom_range(1) ? h("MND_REGION_CTRL_PINNED") : 0) |
        ($urandom_range(7) << h("MND_REGION_CTRL_SLICE_SHIFT"));
    write(mnd_region_reg(region, h("MND_REGION_START")), start);
    write(mnd_region_reg(region, h("MND_REGION_LIMIT")), limit & h("MND_REGION_PAGE_MASK"));
    write(mnd_region_reg(region, h("MND_REGION_CTRL")), ctrl);
  endtask

  task automatic remap(input int unsigned region, input bit enable, input bit loaded);
    write_region_shadow(region, enable);
    cycles($urandom_range(10));
    check_read(mnd_region_reg(region, h("MND_REGION_ACTIVE_CTRL")));
    clean_length = $urandom_range(60, 30);
    if (loaded) load_ports(10, 60);
    write(h("MND_REMAP_CTRL"), h("MND_REMAP_CTRL_START") | (region << h(
          "MND_REMAP_CTRL_REGION_SHIFT")));
    settle();
    check_read(h("MND_REMAP_CTRL"));
    check_read(h("MND_STATUS"));

    // A second START while busy is ignored
    write(h("MND_REMAP_CTRL"), h("MND_REMAP_CTRL_START") | (((region + 1) % NUM_REGIONS) << h(
          "MND_REMAP_CTRL_REGION_SHIFT")));
    if (loaded) begin
      cycles($urandom_range(30));
      port_loaded <= '0;
    end
    wait_remap_done();
    check_read(h("MND_REMAP_CTRL"));
    check_read(h("MND_STATUS"));
    check_read(mnd_region_reg(region, h("MND_REGION_ACTIVE_CTRL")));
    wait_generation_settled();
  endtask

  // A poison entry in the new range refuses the remap, and the same remap
  // applies once the entry has gone
  task automatic remap_poisoned(input int unsigned region);
    logic        [31:0] page;
    int unsigned        slice;
    int unsigned        item;
    page  = $urandom() & h("MND_REGION_PAGE_MASK");
    slice = $urandom_range(NUM_SLICES - 1);
    item  = $urandom_range(POISON_ENTRIES - 1);
    for (int unsigned pass = 0; pass < 2; pass++) begin
      write(mnd_region_reg(region, h("MND_REGION_START")), page);
      write(mnd_region_reg(region, h("MND_REGION_LIMIT")), page);
      write(mnd_region_reg(region, h("MND_REGION_CTRL")), h("MND_REGION_CTRL_ENABLE"));
      poison_valid[slice][item] <= pass == 0;
      poison_line[slice][item]  <= {(ADDR_W - 12)'(page), 6'($urandom())};
      cycles(2);
      write(h("MND_REMAP_CTRL"), h("MND_REMAP_CTRL_START") | (region << h(
            "MND_REMAP_CTRL_REGION_SHIFT")));
      settle();
      wait_remap_done();
      if (model_remap_refused != (pass == 0)) begin
        tb_error(
            $sformatf(
            "remap of region %0d pass %0d: model REFUSED %0b", region, pass, model_remap_refused));
      end
      check_read(h("MND_REMAP_CTRL"));
      check_read(mnd_region_reg(region, h("MND_REGION_ACTIVE_CTRL")));
      wait_generation_settled();
    end
    poison_valid[slice][item] <= 1'b0;
    poison_line[slice][item]  <= '0;
  endtask

  task automatic test_regions();
    wait_generation_settled();
    wait_engine_idle();

    // Shadow entries stay out of cfg.region until a remap
    for (int unsigned region = 0; region < NUM_REGIONS; region++) write_region_shadow(region, 1'b1);
    cycles(20);
    read_all();

    for (int unsigned step = 0; step < 2 * NUM_REGIONS; step++) begin
      int unsigned region = (step < NUM_REGIONS) ? step : $urandom_range(NUM_REGIONS - 1);
      remap(region, (step < NUM_REGIONS) || ($urandom_range(3) != 0), $urandom_range(1));
    end

    // The clean step waits for a running maintenance operation
    maint_length = 120;
    write(h("MND_MAINT_CTRL"), h("MND_MAINT_CTRL_START") | (32'(MAINT_BY_PART) << h(
          "MND_MAINT_CTRL_KIND_SHIFT")));
    cycles(4);
    remap($urandom_range(NUM_REGIONS - 1), 1'b1, 1'b0);
    wait_engine_idle();
    remap_poisoned($urandom_range(NUM_REGIONS - 1));
    maint_length = 4;
    write(h("MND_IRQ_STATUS"), irq_mask());
    read_all();
  endtask

  // ==========================================================================
  // Test steps: maintenance registers
  // ==========================================================================

  task automatic test_maintenance();
    logic [31:0] control;
    wait_engine_idle();
    repeat (16) begin
      write(h("MND_MAINT_BASE_LO"), $urandom());
      write(h("MND_MAINT_BASE_HI"), $urandom());
      write(h("MND_MAINT_LIMIT_LO"), $urandom());
      write(h("MND_MAINT_LIMIT_HI"), $urandom());
      write(h("MND_MAINT_SEL"), $urandom());
      maint_length = $urandom_range(60, 30);
      control = ($urandom_range(3) << h("MND_MAINT_CTRL_OP_SHIFT")) |
          ($urandom_range(2) << h("MND_MAINT_CTRL_KIND_SHIFT"));
      write(h("MND_MAINT_CTRL"), control | h("MND_MAINT_CTRL_START"));
      settle();
      check_read(h("MND_MAINT_CTRL"));
      check_read(h("MND_STATUS"));
      write(h("MND_MAINT_CTRL"), control | h("MND_MAINT_CTRL_START"));
      wait_engine_idle();
      check_read(h("MND_MAINT_CTRL"));
      check_read(h("MND_IRQ_STATUS"));
      write(h("MND_IRQ_STATUS"), $urandom_range(1) ? h("MND_IRQ_MAINT_DONE") : 0);
      check_read(h("MND_IRQ_STATUS"));
    end
    maint_length = 4;
    write(h("MND_IRQ_STATUS"), irq_mask());
    read_all();
  endtask

  // ==========================================================================
  // Test steps: counters
  // ==========================================================================

  task automatic clear_counters();
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
        write(mnd_cnt_reg(part, counter_offset(counter)), $urandom());
      end
      for (int unsigned counter = 0; counter < PF_COUNTERS; counter++) begin
        write(pf_counter_reg(part, counter), $urandom(), 4'($urandom()));
      end
    end
  endtask

  // Every prefetch source reports for one partition in one cycle: NUM_PORTS
  // issues, NUM_PORTS + 2 * NUM_SLICES drops, or NUM_SLICES of one slice kind
  task automatic pf_burst(input int unsigned part, input mnd_pf_evt_e slice_kind,
                          input int unsigned sources);
    @(posedge clk);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      pf_issue_manual[port] <= pf_event(port < sources, PF_EVT_ISSUED, PF_DROP_NONE, part);
      pf_drop_manual[port]  <= pf_event(port < sources, PF_EVT_DROPPED, PF_DROP_REGION, part);
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      pf_slice_manual[slice] <= pf_event(
          slice < sources,
          slice_kind,
          (slice_kind == PF_EVT_DROPPED) ? PF_DROP_SLICE_CAP : PF_DROP_NONE,
          part
      );
      pf_timeout_manual[slice] <= pf_event(slice < sources, PF_EVT_DROPPED, PF_DROP_TIMEOUT, part);
    end
  endtask

  task automatic test_pf_counters();
    int unsigned part;
    mnd_pf_evt_e kinds[5] = '{
        PF_EVT_PRESENT,
        PF_EVT_FILLED,
        PF_EVT_DROPPED,
        PF_EVT_USEFUL_HIT,
        PF_EVT_USEFUL_MERGE
    };
    clear_counters();
    read_all();

    // Full bursts on one partition, every slice kind
    foreach (kinds[index]) begin
      part = $urandom_range(NUM_PARTS - 1);
      repeat ($urandom_range(5, 1)) pf_burst(part, kinds[index], NUM_SLICES);
      @(posedge clk);
      clear_events();
      read_all();
    end

    // Partial bursts, several partitions and a clear in the middle
    repeat (6) begin
      part = $urandom_range(NUM_PARTS - 1);
      pf_burst(part, kinds[$urandom_range(4)], $urandom_range(NUM_SLICES, 1));
      pf_burst((part + 1) % NUM_PARTS, kinds[$urandom_range(4)], $urandom_range(NUM_SLICES, 1));
      @(posedge clk);
      clear_events();
      write(pf_counter_reg(part, $urandom_range(PF_COUNTERS - 1)), $urandom());
    end
    read_all();

    // A clear in the cycle in which a burst reaches the counter
    repeat (4) begin
      part = $urandom_range(NUM_PARTS - 1);
      fork
        begin
          cycles($urandom_range(4));
          pf_burst(part, PF_EVT_DROPPED, NUM_SLICES);
          @(posedge clk);
          clear_events();
        end
        write(pf_counter_reg(part, PF_DROPPED), '0, 4'h0);
      join
      read_all();
    end
  endtask

  task automatic test_counters();
    int unsigned part;
    clear_counters();
    read_all();

    // Random records from every slice, several on one partition per cycle
    repeat (4) begin
      random_error_percent = 10;
      @(posedge clk);
      random_events <= 1'b1;
      cycles($urandom_range(800, 200));
      random_events <= 1'b0;
      read_all();
      repeat (6) begin
        part = $urandom_range(NUM_PARTS - 1);
        write(mnd_cnt_reg(part, counter_offset($urandom_range(COUNTERS - 1))), $urandom(), 4'hF,
              1'b0);
        write(mnd_cnt_reg(part, counter_offset($urandom_range(COUNTERS - 1))), $urandom());
        write(pf_counter_reg(part, $urandom_range(PF_COUNTERS - 1)), $urandom(), 4'hF, 1'b0);
        write(pf_counter_reg(part, $urandom_range(PF_COUNTERS - 1)), $urandom());
      end
      read_all();
    end

    // Every slice counts the same partition in the same cycle
    part = $urandom_range(NUM_PARTS - 1);
    repeat (10) begin
      @(posedge clk);
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        count_manual[slice] <= '{
            valid: 1'b1,
            part: PART_W'(part),
            hit: 1'b1,
            miss: 1'b1,
            bypass: 1'b1,
            prot_overflow: 1'b1
        };
      end
    end
    @(posedge clk);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      count_manual[slice] <= '{
          valid: 1'b0,
          part: PART_W'(part),
          hit: 1'b1,
          miss: 1'b1,
          bypass: 1'b1,
          prot_overflow: 1'b1
      };
    end
    cycles(3);
    clear_events();
    read_all();
  endtask

  // ==========================================================================
  // Test steps: error log and interrupt
  // ==========================================================================

  task automatic raise_error(input int unsigned slice, input mnd_err_e kind);
    mnd_err_evt_t record;
    record      = random_error(100);
    record.kind = kind;
    @(posedge clk);
    err_manual[slice] <= record;
    @(posedge clk);
    err_manual[slice] <= '0;
  endtask

  task automatic read_log();
    settle();
    check_read(h("MND_ERRLOG_STATUS"));
    check_read(h("MND_ERRLOG_ADDR_LO"));
    check_read(h("MND_ERRLOG_ADDR_HI"));
    check_read(h("MND_IRQ_STATUS"));
  endtask

  task automatic test_error_log();
    mnd_err_evt_t records[NUM_SLICES];

    write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));
    write(h("MND_IRQ_STATUS"), irq_mask());
    read_log();

    // Each kind alone: log fields, counters and interrupt bits
    for (int kind = ERR_DATA_CORR; kind <= ERR_MERGE_LOST; kind++) begin
      write(h("MND_IRQ_ENABLE"), $urandom());
      raise_error($urandom_range(NUM_SLICES - 1), mnd_err_e'(kind));
      read_log();
      raise_error($urandom_range(NUM_SLICES - 1), mnd_err_e'($urandom_range(
                  ERR_MERGE_LOST, ERR_DATA_CORR)));
      read_log();
      write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_OVERFLOW"));
      write(h("MND_ERRLOG_STATUS"), 0);
      read_log();
      write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID") | $urandom());
      write(h("MND_IRQ_STATUS"), $urandom());
      read_log();
      write(h("MND_IRQ_STATUS"), irq_mask());
      read_log();
    end

    // Several slices in one cycle into an empty log
    repeat (4) begin
      write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));
      @(posedge clk);
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        records[slice] = random_error(60);
        err_manual[slice] <= records[slice];
      end
      @(posedge clk);
      clear_events();
      read_log();
    end

    // Every source of several slices in one cycle: each record counts, the
    // log keeps the first and sets OVERFLOW even when it was empty
    repeat (4) begin
      write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));
      write(h("MND_IRQ_STATUS"), irq_mask());
      repeat (2) begin
        @(posedge clk);
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          err_manual[slice] <= random_error(80);
          for (int unsigned source = 0; source < ERR_SOURCES - 1; source++) begin
            err_extra_manual[slice][source] <= random_error(80);
          end
        end
      end
      @(posedge clk);
      clear_events();
      read_log();
      read_all();
    end

    // One slice alone with two records: OVERFLOW from a single slice
    write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));
    @(posedge clk);
    err_manual[0]                      <= random_error(100);
    err_extra_manual[0][ERR_SOURCES-2] <= random_error(100);
    @(posedge clk);
    clear_events();
    read_log();
    read_all();

    // Memory port errors: alone, two of one port, several ports, and with
    // slice errors in the same cycle, which are held ahead of them
    for (int unsigned step = 0; step < 8; step++) begin
      write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));
      write(h("MND_IRQ_STATUS"), irq_mask());
      write(h("MND_IRQ_ENABLE"), $urandom());
      @(posedge clk);
      for (int unsigned port = 0; port < NUM_MEM_PORTS; port++) begin
        mem_err_manual[port] <= random_mem_error((step < 2) ? ((port == 0) ? 100 : 0) : 60);
      end
      if (step >= 6) begin
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          err_manual[slice] <= random_error(50);
        end
      end
      @(posedge clk);
      clear_events();
      read_log();
      read_all();
    end

    // A full poison table sets its bit every cycle until it empties
    write(h("MND_IRQ_ENABLE"), irq_mask());
    @(posedge clk);
    slice_poison_full[$urandom_range(NUM_SLICES-1)] <= 1'b1;
    settle();
    check_read(h("MND_STATUS"));
    write(h("MND_IRQ_STATUS"), h("MND_IRQ_POISON_FULL"));
    settle();
    check_read(h("MND_IRQ_STATUS"));
    @(posedge clk);
    slice_poison_full <= '0;
    settle();
    check_read(h("MND_STATUS"));
    check_read(h("MND_IRQ_STATUS"));
    write(h("MND_IRQ_STATUS"), h("MND_IRQ_POISON_FULL"));
    settle();
    check_read(h("MND_IRQ_STATUS"));
    write(h("MND_IRQ_STATUS"), irq_mask());
    read_all();
  endtask

  // ==========================================================================
  // Test steps: poison table
  // ==========================================================================

  task automatic test_poison();
    repeat (3) begin
      @(posedge clk);
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        for (int unsigned entry = 0; entry < POISON_ENTRIES; entry++) begin
          poison_valid[slice][entry] <= 1'($urandom());
          poison_line[slice][entry]  <= {$urandom(), $urandom()};
        end
      end
      settle();
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        for (int unsigned entry = 0; entry < POISON_ENTRIES; entry++) begin
          check_read(mnd_poison_reg(slice, entry, h("MND_POISON_LO")));
          check_read(mnd_poison_reg(slice, entry, h("MND_POISON_HI")));
          check_read(mnd_poison_reg(slice, entry, h("MND_POISON_LO")), 1'b0);
        end
      end
    end
  endtask

  // ==========================================================================
  // Test steps: refused accesses with live state
  // ==========================================================================

  task automatic test_refusals();
    // State for the refused writes to disturb
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      write_shadow(part, $urandom() & WAY_MASK_MASK, random_policy());
    end
    write(h("MND_COMMIT"), $urandom() & EPOCH_PARTITIONS);
    random_error_percent = 20;
    @(posedge clk);
    random_events <= 1'b1;
    cycles(100);
    random_events <= 1'b0;
    write(h("MND_IRQ_ENABLE"), irq_mask());
    read_all();

    sweep_nonsecure_writes();
    sweep_reads(1'b0);
    sweep_read_only_writes();
    sweep_unmapped_writes();

    write(h("MND_EPOCH_ADVANCE"), EPOCH_PARTITIONS);
    wait_generation_settled();
    wait_engine_idle();
    read_all();
  endtask

  // ==========================================================================
  // Test steps: reset in mid-operation
  // ==========================================================================

  task automatic test_reset_under_load();
    int unsigned part;
    for (int round = 0; round < 3; round++) begin
      part = $urandom_range(NUM_PARTS - 1);
      write(mnd_part_reg(part, h("MND_PART_EPOCH_TIMER")), $urandom_range(9, 2));
      write(h("MND_QOS_MAP_BASE"), $urandom());
      write(h("MND_CTRL"), h("MND_CTRL_PART_EN"));
      write_region_shadow($urandom_range(NUM_REGIONS - 1), 1'b1);
      write(h("MND_PF_DISABLE"), $urandom());
      write_prefetch(part, random_prefetch());
      write(h("MND_COMMIT"), 1 << part);
      pf_stamp_percent = 20;
      pf_longest       = 30;
      pf_load <= 1'b1;
      load_ports(100, 200);
      write(h("MND_CTRL"), 0);
      random_error_percent = 20;
      @(posedge clk);
      random_events <= 1'b1;
      maint_length = 300;
      write(h("MND_MAINT_CTRL"), h("MND_MAINT_CTRL_START"));
      if (round == 1) begin
        port_loaded <= '0;
        wait_generation_settled();
        clean_length = 300;
        write(h("MND_REMAP_CTRL"), h("MND_REMAP_CTRL_START"));
      end
      cycles($urandom_range(60, 5));
      enter_reset($urandom_range(6, 1));
      leave_reset();
      finish_init();
      read_all();
    end
    pf_load <= 1'b0;
    wait_generation_settled();
  endtask

  // ==========================================================================
  // Test steps: counter saturation
  // ==========================================================================

  // Counting from zero to all ones takes 2^32 events, so the counted counters
  // of the partition are preloaded by force and release, and the model with
  // them. The events that follow run through the same adders as any other.
  logic [           31:0]                  preload_value;
  logic [  NUM_PARTS-1:0][   COUNTERS-1:0] preload_select;
  event                                    preload_now;

  logic [  NUM_PARTS-1:0][PF_COUNTERS-1:0] pf_preload_select;
  logic [PF_COUNTERS-1:0][           31:0] pf_preload_value;

  for (genvar part = 0; part < NUM_PARTS; part++) begin : gen_preload_part
    for (genvar index = 0; index < COUNTERS; index++) begin : gen_preload_counter
      always @(preload_now) begin
        if (preload_select[part][index]) begin
          force dut.u_counters.counter[part][index] = preload_value;
          release dut.u_counters.counter[part][index];
        end
      end
    end
    for (genvar index = 0; index < PF_COUNTERS; index++) begin : gen_preload_pf_counter
      always @(preload_now) begin
        if (pf_preload_select[part][index]) begin
          force dut.u_counters.pf_counter[part][index] = pf_preload_value[index];
          release dut.u_counters.pf_counter[part][index];
        end
      end
    end
  end

  // Prefetch events per cycle of the steady pattern: every port issues and
  // drops, every slice times one out, and slice s reports kind s % 4
  function automatic int unsigned pf_steady_count(int unsigned counter);
    int unsigned count = 0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      if (slice % 4 == 0 && counter == PF_PRESENT) count++;
      if (slice % 4 == 1 && counter == PF_FILLED) count++;
      if (slice % 4 == 2 && counter == PF_DROPPED) count++;
      if (slice % 4 == 3 && counter == PF_USEFUL) count++;
    end
    if (counter == PF_ISSUED) count += NUM_PORTS;
    if (counter == PF_DROPPED) count += NUM_PORTS + NUM_SLICES;
    return count;
  endfunction

  function automatic mnd_pf_evt_e pf_steady_kind(int unsigned slice);
    case (slice % 4)
      0: return PF_EVT_PRESENT;
      1: return PF_EVT_FILLED;
      2: return PF_EVT_DROPPED;
      default: return (slice % 8 == 3) ? PF_EVT_USEFUL_HIT : PF_EVT_USEFUL_MERGE;
    endcase
  endfunction

  task automatic preload_counters(input int unsigned part, input mnd_err_e kind,
                                  input logic [31:0] value,
                                  input logic [31:0] pf_value[PF_COUNTERS]);
    @(negedge clk);
    preload_value  = value;
    preload_select = '0;
    for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
      if (counter <= COUNT_PROT_OVERFLOW || counter == error_counter(kind)) begin
        preload_select[part][counter_offset(counter)/4] = 1'b1;
        model_counter[part][counter] = value;
      end
    end
    pf_preload_select = '0;
    for (int unsigned counter = 0; counter < PF_COUNTERS; counter++) begin
      pf_preload_select[part][pf_counter_offset_in(header_cache, counter)/4] = 1'b1;
      pf_preload_value[pf_counter_offset_in(header_cache, counter)/4] = pf_value[counter];
      model_pf_counter[part][counter] = pf_value[counter];
    end
    ->preload_now;
    @(posedge clk);
  endtask

  // Every slice reports a hit, miss, bypass and overflow record and one error
  // of the chosen kind each cycle. The model adds the bulk of them at once
  // while the testbench clock stands.
  task automatic steady_events(input int unsigned part, input mnd_err_e kind,
                               input longint unsigned length);
    mnd_err_evt_t record;
    @(posedge clk);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      count_manual[slice] <= '{
          valid: 1'b1,
          part: PART_W'(part),
          hit: 1'b1,
          miss: 1'b1,
          bypass: 1'b1,
          prot_overflow: 1'b1
      };
      record = random_error(100);
      record.kind = kind;
      record.part = PART_W'(part);
      err_manual[slice] <= record;
      pf_slice_manual[slice] <= pf_event(1'b1, pf_steady_kind(slice), PF_DROP_NONE, part);
      pf_timeout_manual[slice] <= pf_event(1'b1, PF_EVT_DROPPED, PF_DROP_TIMEOUT, part);
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      pf_issue_manual[port] <= pf_event(1'b1, PF_EVT_ISSUED, PF_DROP_NONE, part);
      pf_drop_manual[port]  <= pf_event(1'b1, PF_EVT_DROPPED, PF_DROP_REGION, part);
    end
    cycles(2);
    @(negedge clk);
    #2;
    fast_mode = 1'b1;
    #(10 * (length - 4));
    fast_mode = 1'b0;
    @(posedge clk);
    for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
      if (counter <= COUNT_PROT_OVERFLOW || counter == error_counter(kind)) begin
        model_counter[part][counter] =
            saturate_long(model_counter[part][counter], NUM_SLICES * (length - 4));
      end
    end
    for (int unsigned counter = 0; counter < PF_COUNTERS; counter++) begin
      model_pf_counter[part][counter] =
          saturate_long(model_pf_counter[part][counter], pf_steady_count(counter) * (length - 4));
    end
    @(posedge clk);
    clear_events();
  endtask

  function automatic int unsigned error_counter(mnd_err_e kind);
    return (kind == ERR_DATA_CORR || kind == ERR_TAG_CORR) ? COUNT_ERR_CORR : COUNT_ERR_UNCORR;
  endfunction

  function automatic logic [31:0] saturate_long(logic [31:0] value, longint unsigned amount);
    longint unsigned sum = longint'(value) + amount;
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  task automatic burst_events(input int unsigned part, input int unsigned slices,
                              input mnd_err_e kind);
    mnd_err_evt_t record;
    @(posedge clk);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      count_manual[slice] <= '{
          valid: (slice < slices),
          part: PART_W'(part),
          hit: 1'b1,
          miss: 1'b1,
          bypass: 1'b1,
          prot_overflow: 1'b1
      };
      record = random_error(100);
      record.valid = (slice < slices);
      record.kind = kind;
      record.part = PART_W'(part);
      err_manual[slice] <= record;
    end
    @(posedge clk);
    clear_events();
  endtask

  // A carry into every bit in turn, each read back, then all ones less 8, up
  // to three short, and a cycle that would carry past
  task automatic test_saturation(input mnd_err_e kind);
    int unsigned            part;
    longint unsigned        boundary;
    longint unsigned        lead;
    longint unsigned        pf_lead;
    logic            [31:0] pf_values[PF_COUNTERS];
    part = $urandom_range(NUM_PARTS - 1);
    clear_counters();
    write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));
    settle();

    // Carry walk
    lead = NUM_SLICES * PRELOAD_CYCLES / 2;
    for (int unsigned bit_index = 1; bit_index < 32; bit_index++) begin
      boundary = longint'(1) << bit_index;
      for (int unsigned counter = 0; counter < PF_COUNTERS; counter++) begin
        pf_lead = pf_steady_count(counter) * PRELOAD_CYCLES / 2;
        pf_values[counter] = (boundary > pf_lead) ? 32'(boundary - pf_lead) : '0;
      end
      preload_counters(part, kind, (boundary > lead) ? 32'(boundary - lead) : '0, pf_values);
      steady_events(part, kind, PRELOAD_CYCLES);
      read_all();
    end

    // Up to all ones less 8
    for (int unsigned counter = 0; counter < PF_COUNTERS; counter++) begin
      pf_values[counter] = 32'(COUNT_TARGET - pf_steady_count(counter) * PRELOAD_CYCLES);
    end
    preload_counters(part, kind, 32'(COUNT_TARGET - NUM_SLICES * PRELOAD_CYCLES), pf_values);
    steady_events(part, kind, PRELOAD_CYCLES);
    read_all();
    burst_events(part, (NUM_SLICES > 2) ? 2 : 1, kind);
    burst_events(part, (NUM_SLICES > 2) ? 3 : 1, kind);
    pf_burst(part, PF_EVT_PRESENT, (NUM_SLICES > 2) ? 2 : 1);
    pf_burst(part, PF_EVT_USEFUL_MERGE, (NUM_SLICES > 2) ? 3 : 1);
    @(posedge clk);
    clear_events();
    read_all();
    burst_events(part, NUM_SLICES, kind);
    pf_burst(part, PF_EVT_PRESENT, NUM_SLICES);
    pf_burst(part, PF_EVT_FILLED, NUM_SLICES);
    @(posedge clk);
    clear_events();
    read_all();
    burst_events(part, NUM_SLICES, kind);
    pf_burst(part, PF_EVT_USEFUL_HIT, NUM_SLICES);
    pf_burst(part, PF_EVT_DROPPED, NUM_SLICES);
    pf_burst(part, PF_EVT_FILLED, NUM_SLICES);
    pf_burst(part, PF_EVT_USEFUL_MERGE, NUM_SLICES);
    @(posedge clk);
    clear_events();
    read_all();
    for (int unsigned counter = 0; counter < PF_COUNTERS; counter++) begin
      if (model_pf_counter[part][counter] != 32'hFFFF_FFFF) begin
        tb_error($sformatf(
                 "saturation step left model prefetch counter %0d at %08h",
                 counter,
                 model_pf_counter[part][counter]
                 ));
      end
    end

    for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
      if ((counter <= COUNT_PROT_OVERFLOW || counter == error_counter(
              kind
          )) && model_counter[part][counter] != 32'hFFFF_FFFF) begin
        tb_error(
            $sformatf(
            "saturation step left model counter %0d at %08h", counter, model_counter[part][counter]
            ));
      end
    end
    write(mnd_cnt_reg(part, counter_offset(COUNT_HIT)), '0, 4'hF, 1'b0);
    clear_counters();
    read_all();
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  // +saturation=corr or +saturation=uncorr runs the saturation step alone,
  // with that error class, in place of the other steps.
  initial begin
    string    saturation;
    mnd_err_e saturation_kind;

    if (!$value$plusargs("saturation=%s", saturation)) saturation = "";
    if (saturation != "") begin
      saturation_kind = (saturation == "corr") ? ERR_TAG_CORR : ERR_DATA_UNCORR_DIRTY;
      if (saturation != "corr" && saturation != "uncorr")
        tb_error({"unknown +saturation=", saturation});
    end

    cycle                = 0;
    mem_err_manual       = '0;
    fast_mode            = 1'b0;
    first_sample         = 1'b1;
    reset_previous       = 1'b1;
    reads_checked        = 0;
    writes_applied       = 0;
    refusals_checked     = 0;
    boundaries_seen      = 0;
    toggles_seen         = 0;
    maint_starts_seen    = 0;
    reclaims_seen        = 0;
    cleans_seen          = 0;
    busy_previous        = '0;
    busy_before_previous = '0;
    pf_old_previous      = 1'b0;
    pf_load              = 1'b0;
    pf_stamp_percent     = 0;
    pf_longest           = 0;
    flights_stamped      = 0;
    pf_preload_select    = '0;
    init_previous        = '0;
    poison_full_previous = '0;
    gen_previous         = 1'b0;
    maint_start_previous = 1'b0;
    clean_start_previous = 1'b0;
    maint_busy_previous  = 1'b0;
    model_reset();

    rst_n                = 1'b0;
    reset_noise          = 1'b1;
    random_events        = 1'b1;
    random_error_percent = 30;
    slice_init_done      = '0;
    slice_poison_full    = '0;
    poison_valid         = '0;
    poison_line          = '0;
    port_loaded          = '0;
    maint_length         = 4;
    clean_length         = 4;
    for (int unsigned port = 0; port < NUM_PORTS; port++) drain_length[port] = 0;
    clear_events();

    // Header address macros agree with the decode
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      if (decode(
              mnd_part_reg(part, h("MND_PART_EPOCH"))
          ).kind != REG_EPOCH || decode(
              mnd_cnt_reg(part, h("MND_CNT_ERR_UNCORR"))
          ).index != part) begin
        tb_error($sformatf("address macros disagree with the decode for partition %0d", part));
      end
    end
    if (decode(
            mnd_region_reg(15, h("MND_REGION_ACTIVE_CTRL"))
        ).kind != REG_REGION_ACTIVE_CTRL || decode(
            mnd_poison_reg(NUM_SLICES - 1, 3, h("MND_POISON_HI"))
        ).kind != REG_POISON_HI || decode(
            mnd_qos_map_reg(NUM_PORTS - 1, 127)
        ).kind != REG_QOS_MAP) begin
      tb_error("address macros disagree with the decode");
    end

    enter_reset(5);
    leave_reset();
    finish_init();

    if (saturation != "") begin
      $display("step: counter saturation");
      test_saturation(saturation_kind);
    end else begin
      $display("step: reset values and address map");
      sweep_reads(1'b1);
      sweep_unmapped_reads();
      sweep_misaligned();
      sweep_reads(1'b0);

      $display("step: read-write registers and byte strobes");
      sweep_read_write();
      sweep_read_only_writes();

      $display("step: epochs and commit");
      test_epochs();
      $display("step: epoch timers");
      test_timers();
      $display("step: admission generation");
      test_generation();
      $display("step: prefetches of the previous generation");
      test_prefetch_drain();
      $display("step: QoS maps");
      test_qos_maps();
      $display("step: region table and remap");
      test_regions();
      $display("step: maintenance registers");
      test_maintenance();
      $display("step: counters");
      test_counters();
      $display("step: prefetch counters");
      test_pf_counters();
      $display("step: error log and interrupt");
      test_error_log();
      $display("step: poison table");
      test_poison();
      $display("step: refused accesses");
      test_refusals();
      $display("step: reset under load");
      test_reset_under_load();
    end

    read_all();
    cycles(20);
    $display("checked %0d reads, %0d refusals, %0d writes applied", reads_checked,
             refusals_checked, writes_applied);
    $display("seen %0d boundaries, %0d toggles, %0d maintenance starts (%0d reclaim), %0d cleans",
             boundaries_seen, toggles_seen, maint_starts_seen, reclaims_seen, cleans_seen);
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", error_count);
    end
    $finish;
  end

endmodule
