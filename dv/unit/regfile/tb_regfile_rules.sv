// ============================================================================
// tb_regfile_rules.sv : cycle-exact register rules of the specification
// ============================================================================

module tb_regfile_rules
  import mnd_pkg::*;
  import mnd_tb_pkg::*;
  import mnd_regs_pkg::*;
#(
    parameter int unsigned NUM_PORTS     = DEF_PORTS,
    parameter int unsigned NUM_SLICES    = DEF_SLICES,
    parameter int unsigned NUM_MEM_PORTS = DEF_MEM_PORTS,
    parameter int unsigned NUM_SETS      = DEF_SETS,
    parameter int unsigned NUM_WAYS      = DEF_WAYS,
    parameter int unsigned NUM_MSHRS     = DEF_MSHRS
);

  // Cycles a walker stub takes from accepting a walk to reporting its end
  localparam int unsigned WALK_CYCLES = 40;

  localparam int unsigned PF_COUNTERS = 5;

  // ==========================================================================
  // Clock and cycle count
  // ==========================================================================
  // A cycle is named by the clock edge that ends it, as in the specification.
  // Stimulus changes on the falling edge, so at a falling edge `cycle` names
  // the edge that will sample what is driven there.
  logic   clk;
  logic   rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(2_000_000 * 10);
    $fatal(1, "watchdog: no end after 2000000 cycles");
  end

  function automatic int unsigned h(string name);
    int known;
    int unsigned value = mnd_reg_value(name, known);
    if (known == 0) $fatal(1, "register header has no %s", name);
    return value;
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic           [APB_ADDR_W-1:0]                                      paddr;
  logic                                                                 psel;
  logic                                                                 penable;
  logic                                                                 pwrite;
  logic           [APB_DATA_W-1:0]                                      pwdata;
  logic           [           3:0]                                      pstrb;
  logic           [           2:0]                                      pprot;
  logic           [APB_DATA_W-1:0]                                      prdata;
  logic                                                                 pready;
  logic                                                                 pslverr;

  mnd_count_evt_t [NUM_SLICES-1:0]                                      count_evt;
  mnd_err_evt_t   [NUM_SLICES-1:0]                                      err_evt;
  mnd_err_sum_t   [NUM_SLICES-1:0]                                      err_sum;
  logic           [NUM_SLICES-1:0]                                      slice_init_done;
  logic           [NUM_SLICES-1:0]                                      slice_poison_full;
  logic           [NUM_SLICES-1:0][POISON_ENTRIES-1:0]                  poison_valid;
  logic           [NUM_SLICES-1:0][POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] poison_line;
  logic           [ NUM_PORTS-1:0]                                      old_gen_busy;
  logic           [ NUM_PORTS-1:0][               1:0]                  port_pf_gen_busy;
  logic           [           1:0]                                      router_pf_gen_busy;
  logic           [NUM_SLICES-1:0][               1:0]                  slice_pf_gen_busy;
  mnd_pf_evt_t    [ NUM_PORTS-1:0]                                      router_pf_issue;
  mnd_pf_evt_t    [ NUM_PORTS-1:0]                                      router_pf_drop;
  mnd_pf_evt_t    [NUM_SLICES-1:0]                                      slice_pf;
  mnd_pf_evt_t    [NUM_SLICES-1:0]                                      slice_pf_timeout;

  logic                                                                 maint_start;
  mnd_maint_cmd_t                                                       maint_cmd;
  logic           [   SLICE_W-1:0]                                      maint_slice;
  logic                                                                 maint_busy;
  logic                                                                 maint_done;
  logic                                                                 remap_clean_start;
  logic           [ ADDR_W-12-1:0]                                      remap_old_base;
  logic           [ ADDR_W-12-1:0]                                      remap_old_limit;
  logic                                                                 remap_old_enable;
  logic           [ ADDR_W-12-1:0]                                      remap_new_base;
  logic           [ ADDR_W-12-1:0]                                      remap_new_limit;
  logic                                                                 remap_new_enable;
  logic                                                                 remap_clean_done;
  logic                                                                 irq;

  mnd_cfg_if cfg_bus ();
  mnd_maint_if walker[NUM_SLICES] ();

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
      .mem_err           ('0),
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

  mnd_maint_engine #(
      .NUM_SLICES(NUM_SLICES)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .maint_start      (maint_start),
      .maint_cmd        (maint_cmd),
      .maint_slice      (maint_slice),
      .maint_busy       (maint_busy),
      .maint_done       (maint_done),
      .remap_clean_start(remap_clean_start),
      .remap_old_base   (remap_old_base),
      .remap_old_limit  (remap_old_limit),
      .remap_old_enable (remap_old_enable),
      .remap_new_base   (remap_new_base),
      .remap_new_limit  (remap_new_limit),
      .remap_new_enable (remap_new_enable),
      .remap_clean_done (remap_clean_done),
      .walker           (walker)
  );

  // ==========================================================================
  // Walker stubs
  // ==========================================================================
  // Each slice takes a walk at once and reports its end WALK_CYCLES later.
  // Slice 0 lists the walks it was given.
  typedef struct {
    mnd_maint_cmd_t cmd;
    longint         accepted;
  } walk_t;

  walk_t walks[$];

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_walker
    int unsigned remaining;

    assign walker[slice].ready = rst_n && remaining == 0;

    always @(posedge clk) begin
      if (!rst_n) begin
        remaining = 0;
        walker[slice].done <= 1'b0;
      end else begin
        walker[slice].done <= 1'b0;
        if (remaining == 1) walker[slice].done <= 1'b1;
        if (remaining != 0) remaining--;
        if (walker[slice].valid && remaining == 0) begin
          remaining = WALK_CYCLES;
          if (slice == 0) walks.push_back('{cmd: walker[slice].cmd, accepted: cycle});
        end
      end
    end
  end

  // ==========================================================================
  // Slice event drive
  // ==========================================================================
  // One record per slice and cycle is enough here; the sum follows it as the
  // slice's merge would build it.
  mnd_err_evt_t err_drive[NUM_SLICES];

  always_comb begin
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      err_evt[slice] = err_drive[slice];
      err_sum[slice] = '0;
      if (err_drive[slice].valid) begin
        err_sum[slice].kinds[err_drive[slice].kind] = 1'b1;
        if (err_is_corrected(err_drive[slice].kind)) begin
          err_sum[slice].corrected[err_drive[slice].part] = 1;
        end
        if (err_is_uncorrectable(err_drive[slice].kind)) begin
          err_sum[slice].uncorrectable[err_drive[slice].part] = 1;
        end
      end
    end
  end

  // Events driven at a falling edge are reported in the cycle `cycle`
  function automatic mnd_err_evt_t error_record(mnd_err_e kind, int unsigned part,
                                                int unsigned set);
    mnd_err_evt_t record;
    record       = '0;
    record.valid = 1'b1;
    record.kind  = kind;
    record.part  = PART_W'(part);
    record.line  = LINE_ADDR_W'(34'h2_0000_0040 + set);
    record.set   = SET_W'(set);
    record.way   = WAY_W'(set % NUM_WAYS);
    return record;
  endfunction

  // ==========================================================================
  // APB
  // ==========================================================================
  // A transfer posted at a falling edge has its setup phase in cycle `cycle`
  // and its access phase in the next one, which is also the cycle at whose
  // end a write takes effect.
  longint last_setup;
  longint last_access;

  task automatic transfer(input logic write, input int unsigned address, input int unsigned data,
                          input logic [3:0] strobes, input logic [2:0] protection,
                          output logic [31:0] read_data, output logic error);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= APB_ADDR_W'(address);
    pwdata  <= data;
    pstrb   <= write ? strobes : 4'h0;
    pprot   <= protection;
    last_setup  = cycle;
    last_access = cycle + 1;
    @(negedge clk);
    penable <= 1'b1;
    #1;
    read_data = prdata;
    error     = pslverr;
    if (pready !== 1'b1) tb_error($sformatf("cycle %0d: PREADY low in an access phase", cycle));
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  task automatic write(input int unsigned address, input int unsigned data,
                       input logic [3:0] strobes = 4'hF);
    logic [31:0] unused_data;
    logic        error;
    transfer(1'b1, address, data, strobes, 3'b000, unused_data, error);
    if (error) tb_error($sformatf("cycle %0d: write of %04h refused", cycle, address));
  endtask

  task automatic read(input int unsigned address, output logic [31:0] data);
    logic error;
    transfer(1'b0, address, 0, 4'h0, 3'b000, data, error);
    if (error) tb_error($sformatf("cycle %0d: read of %04h refused", cycle, address));
  endtask

  // Falling edge before the edge of cycle `target`
  task automatic reach(input longint target);
    if (cycle > target)
      tb_error($sformatf("stimulus late: cycle %0d already past %0d", cycle, target));
    while (cycle < target) @(negedge clk);
  endtask

  task automatic idle(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic expect_field(input string what, input logic [31:0] actual,
                              input logic [31:0] expected);
    if (actual !== expected) begin
      tb_error($sformatf(
               "%s: read %08h, expected %08h (setup phase in cycle %0d)",
               what,
               actual,
               expected,
               last_setup
               ));
    end
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  task automatic reset_block();
    rst_n              <= 1'b0;
    psel               <= 1'b0;
    penable            <= 1'b0;
    pwrite             <= 1'b0;
    paddr              <= '0;
    pwdata             <= '0;
    pstrb              <= '0;
    pprot              <= '0;
    count_evt          <= '0;
    slice_init_done    <= '0;
    slice_poison_full  <= '0;
    poison_valid       <= '0;
    poison_line        <= '0;
    old_gen_busy       <= '0;
    port_pf_gen_busy   <= '0;
    router_pf_gen_busy <= '0;
    slice_pf_gen_busy  <= '0;
    router_pf_issue    <= '0;
    router_pf_drop     <= '0;
    slice_pf           <= '0;
    slice_pf_timeout   <= '0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) err_drive[slice] <= '0;
    idle(4);
    rst_n <= 1'b1;
    idle(2);
    slice_init_done <= '1;
    idle(4);
  endtask

  // ==========================================================================
  // Initialization: INIT_DONE one cycle after the last slice finishes
  // ==========================================================================
  // The last slice reports its sweep done in cycle d. A read whose setup phase
  // is in cycle d returns INIT_DONE clear, one in cycle d + 1 returns it set.
  task automatic test_init_done();
    logic   [31:0] value;
    longint        done_cycle;
    for (int unsigned late = 0; late < 2; late++) begin
      rst_n           <= 1'b0;
      slice_init_done <= '0;
      idle(4);
      rst_n <= 1'b1;
      idle(3);
      slice_init_done <= '1;
      slice_init_done[NUM_SLICES-1] <= 1'b0;
      idle(5);
      slice_init_done[NUM_SLICES-1] <= 1'b1;
      done_cycle = cycle;
      #1;
      if (cfg_bus.accept !== 1'b0) tb_error($sformatf("cycle %0d: accept before INIT_DONE", cycle));
      if (late != 0) begin
        @(negedge clk);
        #1;
        if (cfg_bus.accept !== 1'b1)
          tb_error($sformatf("cycle %0d: no accept with INIT_DONE", cycle));
      end
      read(h("MND_STATUS"), value);
      expect_field($sformatf("STATUS.INIT_DONE, setup %0d cycle(s) after the slices' report", late),
                   value & h("MND_STATUS_INIT_DONE"), late != 0 ? h("MND_STATUS_INIT_DONE") : 0);
    end
    reset_block();
  endtask

  // ==========================================================================
  // Interrupt and error log timing
  // ==========================================================================
  // An event reported in cycle t is in IRQ_STATUS, the log and the counters
  // for a read whose setup phase is in cycle t + 2 or later, and irq is high
  // from cycle t + 2.
  task automatic report_and_read(input int unsigned delay, input mnd_err_e kind,
                                 input int unsigned address, output logic [31:0] value);
    longint reported;
    reported = cycle;
    err_drive[2] <= error_record(kind, 5, 17);
    @(negedge clk);
    err_drive[2] <= '0;
    reach(reported + delay);
    read(address, value);
  endtask

  task automatic test_irq_timing();
    logic   [31:0] value;
    longint        reported;

    write(h("MND_IRQ_ENABLE"), 32'hF);
    idle(2);

    reported = cycle;
    err_drive[2] <= error_record(ERR_DATA_UNCORR_DIRTY, 5, 17);
    @(negedge clk);
    err_drive[2] <= '0;
    #1;
    if (irq !== 1'b0) tb_error($sformatf("cycle %0d: irq high one cycle after the report", cycle));
    @(negedge clk);
    #1;
    if (irq !== 1'b1) tb_error($sformatf("cycle %0d: irq low two cycles after the report", cycle));
    write(h("MND_IRQ_STATUS"), 32'hF);
    write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));

    report_and_read(1, ERR_DATA_UNCORR_DIRTY, h("MND_IRQ_STATUS"), value);
    expect_field("IRQ_STATUS, setup one cycle after the report", value, 0);
    write(h("MND_IRQ_STATUS"), 32'hF);
    report_and_read(2, ERR_DATA_UNCORR_DIRTY, h("MND_IRQ_STATUS"), value);
    expect_field("IRQ_STATUS, setup two cycles after the report", value, h("MND_IRQ_ERR_UNCORR"));
    write(h("MND_IRQ_STATUS"), 32'hF);
    write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));
    report_and_read(1, ERR_DATA_CORR, h("MND_ERRLOG_STATUS"), value);
    expect_field("ERRLOG_STATUS.VALID, setup one cycle after the report", value & h(
                 "MND_ERRLOG_VALID"), 0);
    write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));
    report_and_read(2, ERR_DATA_CORR, h("MND_ERRLOG_STATUS"), value);
    expect_field("ERRLOG_STATUS.VALID, setup two cycles after the report", value & h(
                 "MND_ERRLOG_VALID"), h("MND_ERRLOG_VALID"));
    write(h("MND_IRQ_STATUS"), 32'hF);

    // A clear and a new event in the same cycle leave the bit set: the event
    // reported in cycle a - 1 sets the bit in cycle a, the clear's access phase
    reported = cycle + 2;
    fork
      begin
        reach(reported);
        err_drive[0] <= error_record(ERR_TAG_UNCORR, 1, 3);
        @(negedge clk);
        err_drive[0] <= '0;
      end
      begin
        reach(reported);
        write(h("MND_IRQ_STATUS"), h("MND_IRQ_ERR_UNCORR"));
      end
    join
    idle(3);
    read(h("MND_IRQ_STATUS"), value);
    expect_field("IRQ_STATUS with a clear and an event in one cycle", value, h("MND_IRQ_ERR_UNCORR"
                 ));
    write(h("MND_IRQ_STATUS"), 32'hF);
    read(h("MND_IRQ_STATUS"), value);
    expect_field("IRQ_STATUS after a clear", value, 0);

    // The log holds the first error, later ones set OVERFLOW, and every one
    // sets its interrupt bit, logged or not
    write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));
    idle(2);
    err_drive[1] <= error_record(ERR_FILL_RESP, 2, 9);
    @(negedge clk);
    err_drive[1] <= error_record(ERR_WB_RESP, 3, 10);
    @(negedge clk);
    err_drive[1] <= '0;
    idle(3);
    read(h("MND_IRQ_STATUS"), value);
    expect_field("IRQ_STATUS from an error the log does not hold", value, h("MND_IRQ_LOST_DATA"));
    read(h("MND_ERRLOG_STATUS"), value);
    expect_field("ERRLOG_STATUS after two errors", value, h("MND_ERRLOG_VALID") | h(
                 "MND_ERRLOG_OVERFLOW") | (h("MND_ERR_FILL_RESP") << h("MND_ERRLOG_KIND_SHIFT"
                 )) | (1 << h("MND_ERRLOG_SLICE_SHIFT")) | (2 << h("MND_ERRLOG_PART_SHIFT"
                 )) | (9 << h("MND_ERRLOG_WAY_SHIFT")) | (9 << h("MND_ERRLOG_SET_SHIFT")));

    // A clear keeps every field but VALID and OVERFLOW
    write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));
    read(h("MND_ERRLOG_STATUS"), value);
    expect_field("ERRLOG_STATUS after a clear", value, (h("MND_ERR_FILL_RESP") << h(
                 "MND_ERRLOG_KIND_SHIFT")) | (1 << h("MND_ERRLOG_SLICE_SHIFT")) | (2 << h(
                 "MND_ERRLOG_PART_SHIFT")) | (9 << h("MND_ERRLOG_WAY_SHIFT")) | (9 << h(
                 "MND_ERRLOG_SET_SHIFT")));
    read(h("MND_ERRLOG_ADDR_LO"), value);
    expect_field("ERRLOG_ADDR_LO after a clear", value, 32'h0000_0049 << 6);
    read(h("MND_ERRLOG_ADDR_HI"), value);
    expect_field("ERRLOG_ADDR_HI after a clear", value, 32'h0000_0080);
    write(h("MND_IRQ_STATUS"), 32'hF);
  endtask

  // An error that reaches the log in the access phase of a clear, one cycle
  // after its report, is held after the clear. One reported a cycle earlier
  // is cleared with the rest.
  task automatic test_errlog_clear_race();
    logic   [31:0] value;
    longint        clear_access;

    for (int offset = -2; offset <= 1; offset++) begin
      write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));
      idle(2);
      err_drive[4] <= error_record(ERR_DATA_CORR, 6, 20);
      @(negedge clk);
      err_drive[4] <= '0;
      idle(3);

      clear_access = cycle + 5;
      fork
        begin
          reach(clear_access - 1 + offset);
          err_drive[3] <= error_record(ERR_TAG_CORR, 4, 33);
          @(negedge clk);
          err_drive[3] <= '0;
        end
        begin
          reach(clear_access - 1);
          write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));
        end
      join
      idle(3);
      read(h("MND_ERRLOG_STATUS"), value);
      if (offset < 0) begin
        expect_field($sformatf(
                     "ERRLOG_STATUS, error reported %0d cycles before the clear", 1 - offset),
                     value & 32'h3, 0);
      end else begin
        expect_field($sformatf(
                     "ERRLOG_STATUS, error reported %0d cycle(s) before the clear", 1 - offset),
                     value, h("MND_ERRLOG_VALID") | (h("MND_ERR_TAG_CORR") << h(
                     "MND_ERRLOG_KIND_SHIFT")) | (3 << h("MND_ERRLOG_SLICE_SHIFT")) | (4 << h(
                     "MND_ERRLOG_PART_SHIFT")) | ((33 % NUM_WAYS) << h("MND_ERRLOG_WAY_SHIFT"
                     )) | (33 << h("MND_ERRLOG_SET_SHIFT")));
      end
    end
    write(h("MND_ERRLOG_STATUS"), h("MND_ERRLOG_VALID"));
  endtask

  // ==========================================================================
  // Counters
  // ==========================================================================
  task automatic count_and_read(input int unsigned delay, input int unsigned address,
                                output logic [31:0] value);
    longint recorded;
    write(address, 0);
    recorded = cycle;
    count_evt[5] <= '{
        valid: 1'b1,
        part: 3'd3,
        hit: 1'b1,
        miss: 1'b0,
        bypass: 1'b0,
        prot_overflow: 1'b0
    };
    @(negedge clk);
    count_evt[5] <= '0;
    reach(recorded + delay);
    read(address, value);
  endtask

  task automatic test_counters();
    logic        [31:0] value;
    int unsigned        hit_reg;
    hit_reg = h("MND_CNT_BASE") + 3 * h("MND_CNT_STRIDE") + h("MND_CNT_HIT");

    // A record in cycle t is counted for a read with its setup phase in t + 2
    count_and_read(1, hit_reg, value);
    expect_field("HIT, setup one cycle after the record", value, 0);
    count_and_read(2, hit_reg, value);
    expect_field("HIT, setup two cycles after the record", value, 1);

    // Any write clears a counter, whatever PSTRB says
    write(hit_reg, 32'hFFFF_FFFF, 4'h0);
    read(hit_reg, value);
    expect_field("HIT after a write with PSTRB zero", value, 0);
  endtask

  // ==========================================================================
  // Epoch timer, advance and commit
  // ==========================================================================
  longint boundary_cycles[NUM_PARTS][$];
  logic [NUM_PARTS-1:0][EPOCH_W-1:0] epoch_seen;

  // The register changes at the edge of the boundary's cycle
  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        if (dut.u_control.epoch_count[part] != epoch_seen[part]) begin
          if (dut.u_control.epoch_count[part] != epoch_seen[part] + 1'b1) begin
            tb_error($sformatf(
                     "cycle %0d: EPOCH of partition %0d jumped from %0d to %0d",
                     cycle - 1,
                     part,
                     epoch_seen[part],
                     dut.u_control.epoch_count[part]
                     ));
          end
          boundary_cycles[part].push_back(cycle - 1);
        end
        epoch_seen[part] = dut.u_control.epoch_count[part];
      end
    end else begin
      epoch_seen = '0;
    end
  end

  function automatic int unsigned part_reg(int unsigned part, string offset);
    return h("MND_PART_BASE") + part * h("MND_PART_STRIDE") + h(offset);
  endfunction

  task automatic expect_boundaries(input int unsigned part, input longint expected[$]);
    if (boundary_cycles[part].size() != expected.size()) begin
      tb_error($sformatf(
               "partition %0d: %0d boundaries, expected %0d",
               part,
               boundary_cycles[part].size(),
               expected.size()
               ));
    end
    foreach (expected[i]) begin
      if (i < boundary_cycles[part].size() && boundary_cycles[part][i] != expected[i]) begin
        tb_error($sformatf(
                 "partition %0d: boundary %0d in cycle %0d, expected %0d",
                 part,
                 i,
                 boundary_cycles[part][i],
                 expected[i]
                 ));
      end
    end
    boundary_cycles[part].delete();
  endtask

  task automatic test_epochs();
    logic   [31:0] value;
    longint        access;
    longint        expected[$];

    // From 0: first boundary N cycles after the access phase, then every N
    write(part_reg(1, "MND_PART_EPOCH_TIMER"), 5);
    access = last_access;
    reach(access + 16);
    write(part_reg(1, "MND_PART_EPOCH_TIMER"), 0);
    idle(10);
    expected = '{access + 5, access + 10, access + 15};
    expect_boundaries(1, expected);

    // The count holds while the timer is zero: two cycles were counted
    // after the last boundary, so N = 5 gives the next one after 3 more
    write(part_reg(1, "MND_PART_EPOCH_TIMER"), 5);
    access = last_access;
    idle(4);
    write(part_reg(1, "MND_PART_EPOCH_TIMER"), 0);
    expected = '{access + 3};
    idle(8);
    expect_boundaries(1, expected);

    // A write does not restart the count; a value at or below the count
    // gives a boundary in the next cycle
    write(part_reg(2, "MND_PART_EPOCH_TIMER"), 20);
    access = last_access;
    reach(access + 12);
    write(part_reg(2, "MND_PART_EPOCH_TIMER"), 30);
    reach(access + 35);
    write(part_reg(2, "MND_PART_EPOCH_TIMER"), 4);
    expected = '{access + 30, last_access + 1};
    idle(2);
    write(part_reg(2, "MND_PART_EPOCH_TIMER"), 0);
    idle(6);
    expect_boundaries(2, expected);

    // EPOCH_ADVANCE in the cycle of a timer boundary makes one boundary
    write(part_reg(3, "MND_PART_EPOCH_TIMER"), 6);
    access = last_access;
    reach(access + 6 - 1);
    write(h("MND_EPOCH_ADVANCE"), 1 << 3);
    if (last_access != access + 6) tb_error("advance not in the timer's boundary cycle");
    reach(access + 13);
    write(part_reg(3, "MND_PART_EPOCH_TIMER"), 0);
    expected = '{access + 6, access + 12};
    idle(4);
    expect_boundaries(3, expected);

    // A COMMIT write in a boundary's cycle is kept for the next boundary,
    // and a shadow write in that cycle is not applied at it
    write(part_reg(4, "MND_PART_WAY_MASK"), 32'h0000_00F0);
    write(h("MND_COMMIT"), 1 << 4);
    write(part_reg(4, "MND_PART_EPOCH_TIMER"), 10);
    access = last_access;
    reach(access + 10 - 1);
    write(h("MND_COMMIT"), 1 << 4);
    reach(access + 10 + 1);
    read(part_reg(4, "MND_PART_ACTIVE_WAY_MASK"), value);
    expect_field("ACTIVE_WAY_MASK after the first boundary", value, 32'h0000_00F0);
    read(h("MND_COMMIT"), value);
    expect_field("COMMIT written in the boundary's cycle", value, 1 << 4);
    write(part_reg(4, "MND_PART_WAY_MASK"), 32'h0000_000F);
    reach(access + 20 - 1);
    write(part_reg(4, "MND_PART_WAY_MASK"), 32'h0000_FF00);
    reach(access + 20 + 1);
    read(part_reg(4, "MND_PART_ACTIVE_WAY_MASK"), value);
    expect_field("ACTIVE_WAY_MASK after a shadow write in the boundary's cycle", value,
                 32'h0000_000F);
    read(h("MND_COMMIT"), value);
    expect_field("COMMIT after the second boundary", value, 0);
    write(part_reg(4, "MND_PART_EPOCH_TIMER"), 0);
    idle(4);
    boundary_cycles[4].delete();
    write(part_reg(4, "MND_PART_WAY_MASK"), 32'h0000_FFFF);
    write(h("MND_COMMIT"), 1 << 4);
    write(h("MND_EPOCH_ADVANCE"), 1 << 4);
    wait_engine_idle();
    boundary_cycles[4].delete();
  endtask

  // ==========================================================================
  // Maintenance scheduling
  // ==========================================================================
  // IRQ_STATUS.MAINT_DONE is set in the cycle after the first cycle in which
  // MAINT_BUSY is low at the end of a software operation. Values sampled at a
  // falling edge are those held in cycle `cycle`.
  logic        busy_held            [3];
  logic        done_held            [2];
  int unsigned maint_done_rises = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      busy_held[2] = busy_held[1];
      busy_held[1] = busy_held[0];
      busy_held[0] = maint_busy;
      done_held[1] = done_held[0];
      done_held[0] = dut.u_counters.irq_status[3];
      if (done_held[0] === 1'b1 && done_held[1] === 1'b0) begin
        maint_done_rises++;
        if (busy_held[1] !== 1'b0 || busy_held[2] !== 1'b1) begin
          tb_error($sformatf(
                   "cycle %0d: MAINT_DONE set, MAINT_BUSY was %b then %b",
                   cycle,
                   busy_held[2],
                   busy_held[1]
                   ));
        end
      end
    end else begin
      busy_held = '{1'b0, 1'b0, 1'b0};
      done_held = '{1'b0, 1'b0};
    end
  end

  task automatic wait_engine_idle();
    logic [31:0] value;
    int unsigned polls = 0;
    do begin
      read(h("MND_STATUS"), value);
      polls++;
    end while ((value & (h(
        "MND_STATUS_MAINT_BUSY"
    ) | h(
        "MND_STATUS_REMAP_BUSY"
    ) | h(
        "MND_STATUS_DRAIN_BUSY"
    ))) != 0 && polls < 2000);
    if (polls >= 2000) tb_error("maintenance never went idle");
  endtask

  // A reclaim walk that falls due while a software operation runs waits for
  // it and is never dropped. MAINT_CTRL.BUSY reads 1 during the reclaim walk,
  // and only the software operation sets MAINT_DONE. The START write is moved
  // across the cycle in which the reclaim walk starts; a START that arrives
  // once the reclaim walk runs starts nothing.
  task automatic test_reclaim_order();
    logic   [31:0] value;
    longint        release_at;
    longint        read_setup   [$];
    logic          read_busy    [$];
    bit            software_ran;

    for (int offset = -2; offset <= 6; offset++) begin
      write(h("MND_CTRL"), 0);
      idle(10);
      walks.delete();
      read_setup.delete();
      read_busy.delete();
      write(h("MND_IRQ_STATUS"), 32'hF);
      old_gen_busy[0] <= 1'b1;
      write(h("MND_CTRL"), h("MND_CTRL_PART_EN"));
      release_at = cycle + 4;
      fork
        begin
          reach(release_at);
          old_gen_busy[0] <= 1'b0;
        end
        begin
          reach(release_at + offset);
          write(h("MND_MAINT_CTRL"), h("MND_MAINT_CTRL_START") | (h("MND_MAINT_KIND_PART") << h(
                "MND_MAINT_CTRL_KIND_SHIFT")));
        end
      join
      repeat (3 * WALK_CYCLES) begin
        read(h("MND_MAINT_CTRL"), value);
        read_setup.push_back(last_setup);
        read_busy.push_back((value & h("MND_MAINT_CTRL_BUSY")) != 0);
      end
      read(h("MND_IRQ_STATUS"), value);

      software_ran = walks.size() == 2 && walks[0].cmd.kind == MAINT_BY_PART;
      if (!(software_ran && walks[1].cmd.kind == MAINT_RECLAIM) &&
          !(walks.size() == 1 && walks[0].cmd.kind == MAINT_RECLAIM && offset > 0)) begin
        tb_error($sformatf(
                 "offset %0d: %0d walks, first kind %0d",
                 offset,
                 walks.size(),
                 walks.size() > 0 ? int'(walks[0].cmd.kind) : -1
                 ));
      end
      expect_field($sformatf("offset %0d: IRQ_STATUS.MAINT_DONE", offset), value & h(
                   "MND_IRQ_MAINT_DONE"), software_ran ? h("MND_IRQ_MAINT_DONE") : 0);
      foreach (walks[w]) begin
        if (walks[w].cmd.kind != MAINT_RECLAIM) continue;
        foreach (read_setup[r]) begin
          if (read_setup[r] > walks[w].accepted && read_setup[r] < walks[w].accepted +
              WALK_CYCLES && !read_busy[r]) begin
            tb_error($sformatf(
                     "offset %0d: MAINT_CTRL.BUSY read 0 in cycle %0d of a reclaim walk",
                     offset,
                     read_setup[r]
                     ));
          end
        end
      end
      $display("reclaim order, START %0d cycles after the drain: %0d walks, software first %0b",
               offset, walks.size(), software_ran);
    end
    write(h("MND_CTRL"), 0);
    idle(10);
    wait_engine_idle();
  endtask

  // MAINT_CTRL.BUSY is high during the clean step of a remap, and the entry
  // applied is the one that the clean step walked
  task automatic test_remap();
    logic [31:0] value;
    int unsigned region_reg;
    region_reg = h("MND_REGION_BASE") + 6 * h("MND_REGION_STRIDE");

    // A write without START changes nothing
    write(h("MND_REMAP_CTRL"), 9);
    read(h("MND_REMAP_CTRL"), value);
    expect_field("REMAP_CTRL after a write without START", value, 0);

    walks.delete();
    write(region_reg + h("MND_REGION_START"), 32'h100);
    write(region_reg + h("MND_REGION_LIMIT"), 32'h1FF);
    write(region_reg + h("MND_REGION_CTRL"), h("MND_REGION_CTRL_ENABLE") | h(
          "MND_REGION_CTRL_PINNED") | (1 << h("MND_REGION_CTRL_SLICE_SHIFT")));
    write(h("MND_REMAP_CTRL"), h("MND_REMAP_CTRL_START") | 6);
    while (walks.size() == 0) @(negedge clk);
    read(h("MND_MAINT_CTRL"), value);
    expect_field("MAINT_CTRL.BUSY during a remap clean", value & h("MND_MAINT_CTRL_BUSY"), h(
                 "MND_MAINT_CTRL_BUSY"));
    read(h("MND_REMAP_CTRL"), value);
    expect_field("REMAP_CTRL during a remap", value, h("MND_REMAP_CTRL_BUSY") | 6);
    write(h("MND_REMAP_CTRL"), h("MND_REMAP_CTRL_START") | 9);
    read(h("MND_REMAP_CTRL"), value);
    expect_field("REMAP_CTRL after a START during a remap", value, h("MND_REMAP_CTRL_BUSY") | 6);
    write(region_reg + h("MND_REGION_START"), 32'h300);
    write(region_reg + h("MND_REGION_CTRL"), h("MND_REGION_CTRL_ENABLE") | (2 << h(
          "MND_REGION_CTRL_SLICE_SHIFT")));
    wait_engine_idle();
    if (walks.size() != 1 || walks[0].cmd.base != LINE_ADDR_W'(28'h100 << 6)) begin
      tb_error($sformatf(
               "remap clean walked %0d ranges, first base %h",
               walks.size(),
               walks.size() > 0 ? walks[0].cmd.base : '0
               ));
    end
    if (cfg_bus.region[6].base != 28'h100 || cfg_bus.region[6].limit != 28'h1FF ||
        cfg_bus.region[6].enable != 1'b1 || cfg_bus.region[6].pinned != 1'b1 ||
        cfg_bus.region[6].slice != 3'd1) begin
      tb_error($sformatf(
               "applied entry %h..%h enable %b pinned %b slice %0d",
               cfg_bus.region[6].base,
               cfg_bus.region[6].limit,
               cfg_bus.region[6].enable,
               cfg_bus.region[6].pinned,
               cfg_bus.region[6].slice
               ));
    end
    read(region_reg + h("MND_REGION_ACTIVE_CTRL"), value);
    expect_field("ACTIVE_CTRL after the remap", value, h("MND_REGION_CTRL_ENABLE") | h(
                 "MND_REGION_CTRL_PINNED") | (1 << h("MND_REGION_CTRL_SLICE_SHIFT")));
    read(h("MND_IRQ_STATUS"), value);
    expect_field("MAINT_DONE after a remap", value & h("MND_IRQ_MAINT_DONE"), 0);
  endtask

  // ==========================================================================
  // Protection bits
  // ==========================================================================
  task automatic test_pprot();
    logic        [31:0] value;
    logic               error;
    int unsigned        timer_reg;
    timer_reg = part_reg(7, "MND_PART_EPOCH_TIMER");
    transfer(1'b1, h("MND_IRQ_ENABLE"), 32'h5, 4'hF, 3'b101, value, error);
    if (error) tb_error("secure write with PPROT[0] and PPROT[2] set refused");
    transfer(1'b0, h("MND_IRQ_ENABLE"), 0, 4'h0, 3'b101, value, error);
    if (error || value != 32'h5) tb_error($sformatf("IRQ_ENABLE read %h error %b", value, error));
    transfer(1'b0, timer_reg, 0, 4'h0, 3'b111, value, error);
    if (!error) tb_error("non-secure read of a secure-read register with PPROT[0] set accepted");
    transfer(1'b0, timer_reg, 0, 4'h0, 3'b100, value, error);
    if (error) tb_error("secure read with PPROT[2] set refused");
    write(h("MND_IRQ_ENABLE"), 0);
  endtask

  // ==========================================================================
  // Prefetch settings
  // ==========================================================================
  function automatic logic [31:0] prefetch_value(bit enable, int unsigned distance);
    return (enable ? h("MND_PREFETCH_ENABLE") : 0) | (distance << h("MND_PREFETCH_DISTANCE_SHIFT"));
  endfunction

  // Commit partition 5 with an EPOCH_ADVANCE, whose access phase is the
  // boundary's cycle; part_change must pulse with epoch_pulse in the next
  // cycle exactly when a setting in force changes
  task automatic commit_prefetch(input logic [31:0] written, input bit enable,
                                 input int unsigned distance, input bit changes);
    logic   [31:0] value;
    logic          toggled;
    logic          gen_before;
    longint        boundary;
    write(part_reg(5, "MND_PART_PREFETCH"), written);
    read(part_reg(5, "MND_PART_PREFETCH"), value);
    expect_field("PREFETCH as written", value, written & (h("MND_PREFETCH_ENABLE") | (h(
                 "MND_PREFETCH_DISTANCE_MASK") << h("MND_PREFETCH_DISTANCE_SHIFT"))));
    write(h("MND_COMMIT"), 1 << 5);
    gen_before = cfg_bus.gen;
    write(h("MND_EPOCH_ADVANCE"), 1 << 5);
    boundary = last_access;
    #1;
    if (cfg_bus.epoch_pulse[5] !== 1'b1 || cfg_bus.part_change[5] !== changes ||
        cfg_bus.part_change != (changes ? 8'h20 : 8'h00)) begin
      tb_error($sformatf(
               "cycle %0d: epoch_pulse %b part_change %b after the boundary in cycle %0d",
               cycle,
               cfg_bus.epoch_pulse,
               cfg_bus.part_change,
               boundary
               ));
    end
    if (cfg_bus.pf_cfg[5].enable !== enable || cfg_bus.pf_cfg[5].distance !== PF_DIST_W'(distance))
      tb_error($sformatf(
               "cycle %0d: cfg.pf_cfg[5] %b/%0d, expected %b/%0d",
               cycle,
               cfg_bus.pf_cfg[5].enable,
               cfg_bus.pf_cfg[5].distance,
               enable,
               distance
               ));
    @(negedge clk);
    #1;
    if (cfg_bus.part_change !== '0)
      tb_error($sformatf("cycle %0d: part_change longer than a cycle", cycle));
    read(part_reg(5, "MND_PART_ACTIVE_PREFETCH"), value);
    expect_field("ACTIVE_PREFETCH after the commit", value, prefetch_value(enable, distance));
    idle(4);
    toggled = cfg_bus.gen !== gen_before;
    if (toggled !== changes) begin
      tb_error(
          $sformatf(
          "commit of PREFETCH %08h: generation toggled %b, expected %b", written, toggled, changes
          ));
    end
  endtask

  task automatic test_prefetch_settings();
    logic [31:0] value;
    logic        error;

    // Reset values
    read(part_reg(5, "MND_PART_PREFETCH"), value);
    expect_field("PREFETCH after reset", value, h("MND_PART_PREFETCH_RESET"));
    read(part_reg(5, "MND_PART_ACTIVE_PREFETCH"), value);
    expect_field("ACTIVE_PREFETCH after reset", value, h("MND_PART_PREFETCH_RESET"));
    read(h("MND_PF_DISABLE"), value);
    expect_field("PF_DISABLE after reset", value, 0);
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      if (cfg_bus.pf_cfg[part].enable !== 1'b0 || cfg_bus.pf_cfg[part].distance !== PF_DIST_W'(32))
        tb_error($sformatf("cfg.pf_cfg[%0d] after reset", part));
    end
    if (cfg_bus.pf_disable !== '0) tb_error("cfg.pf_disable after reset");

    // Secure access only
    transfer(1'b0, part_reg(5, "MND_PART_PREFETCH"), 0, 4'h0, 3'b010, value, error);
    if (!error || value != 0) tb_error("non-secure read of PREFETCH accepted");
    transfer(1'b1, part_reg(5, "MND_PART_PREFETCH"), 32'h0000_0101, 4'hF, 3'b010, value, error);
    if (!error) tb_error("non-secure write of PREFETCH accepted");
    transfer(1'b1, part_reg(5, "MND_PART_ACTIVE_PREFETCH"), 32'h0000_0101, 4'hF, 3'b000, value,
             error);
    if (!error) tb_error("write of ACTIVE_PREFETCH accepted");
    transfer(1'b1, h("MND_PF_DISABLE"), 32'hFFFF, 4'hF, 3'b010, value, error);
    if (!error) tb_error("non-secure write of PF_DISABLE accepted");
    transfer(1'b0, h("MND_PF_DISABLE"), 0, 4'h0, 3'b010, value, error);
    if (error) tb_error("non-secure read of PF_DISABLE refused");

    // Shadow writes stay out of force until a committed boundary
    write(part_reg(5, "MND_PART_PREFETCH"), prefetch_value(1'b1, 9));
    write(h("MND_EPOCH_ADVANCE"), 1 << 5);
    read(part_reg(5, "MND_PART_ACTIVE_PREFETCH"), value);
    expect_field("ACTIVE_PREFETCH after an uncommitted boundary", value, h("MND_PART_PREFETCH_RESET"
                 ));

    // DISTANCE in force is 1 to 32, and a commit changes the generation only
    // when a value in force changes
    commit_prefetch(prefetch_value(1'b1, 9), 1'b1, 9, 1'b1);
    commit_prefetch(prefetch_value(1'b1, 0), 1'b1, 1, 1'b1);
    commit_prefetch(prefetch_value(1'b1, 1), 1'b1, 1, 1'b0);
    commit_prefetch(prefetch_value(1'b1, 63) | 32'hFFFF_C0FE, 1'b1, 32, 1'b1);
    commit_prefetch(prefetch_value(1'b1, 33), 1'b1, 32, 1'b0);
    commit_prefetch(prefetch_value(1'b1, 32), 1'b1, 32, 1'b0);
    commit_prefetch(prefetch_value(1'b0, 32), 1'b0, 32, 1'b1);
    commit_prefetch(prefetch_value(1'b0, 31), 1'b0, 31, 1'b1);

    // Byte strobes: DISTANCE is in byte 1, ENABLE in byte 0
    write(part_reg(5, "MND_PART_PREFETCH"), prefetch_value(1'b1, 5), 4'b0010);
    read(part_reg(5, "MND_PART_PREFETCH"), value);
    expect_field("PREFETCH after a byte 1 write", value, prefetch_value(1'b0, 5));
    write(part_reg(5, "MND_PART_PREFETCH"), prefetch_value(1'b1, 7), 4'b0001);
    read(part_reg(5, "MND_PART_PREFETCH"), value);
    expect_field("PREFETCH after a byte 0 write", value, prefetch_value(1'b1, 5));

    // PF_DISABLE drives cfg.pf_disable from the cycle after its access phase
    write(h("MND_PF_DISABLE"), 32'hFFFF_A5C3, 4'b0001);
    #1;
    if (cfg_bus.pf_disable !== 16'h00C3)
      tb_error($sformatf("cfg.pf_disable %04h after a byte 0 write", cfg_bus.pf_disable));
    write(h("MND_PF_DISABLE"), 32'hFFFF_A5C3);
    read(h("MND_PF_DISABLE"), value);
    expect_field("PF_DISABLE", value, 32'h0000_A5C3);
    if (cfg_bus.pf_disable !== 16'hA5C3)
      tb_error($sformatf("cfg.pf_disable %04h, expected a5c3", cfg_bus.pf_disable));
    write(h("MND_PF_DISABLE"), 0);
    #1;
    if (cfg_bus.pf_disable !== '0) tb_error("cfg.pf_disable not cleared");
    write(part_reg(5, "MND_PART_PREFETCH"), h("MND_PART_PREFETCH_RESET"));
    write(h("MND_COMMIT"), 1 << 5);
    write(h("MND_EPOCH_ADVANCE"), 1 << 5);
    wait_engine_idle();
  endtask

  // ==========================================================================
  // Prefetch counters
  // ==========================================================================
  function automatic int unsigned pf_reg(int unsigned part, string counter);
    return h("MND_PF_CNT_BASE") + part * h("MND_PF_CNT_STRIDE") + h(counter);
  endfunction

  function automatic mnd_pf_evt_t pf_record(mnd_pf_evt_e kind, int unsigned part);
    mnd_pf_evt_t record;
    record.valid  = 1'b1;
    record.kind   = kind;
    record.reason = (kind == PF_EVT_DROPPED) ? PF_DROP_NO_VICTIM : PF_DROP_NONE;
    record.part   = PART_W'(part);
    return record;
  endfunction

  // Every source reports for partition 2 in one cycle
  task automatic pf_all_sources(input mnd_pf_evt_e slice_kind);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      router_pf_issue[port] <= pf_record(PF_EVT_ISSUED, 2);
      router_pf_drop[port]  <= pf_record(PF_EVT_DROPPED, 2);
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      slice_pf[slice]         <= pf_record(slice_kind, 2);
      slice_pf_timeout[slice] <= pf_record(PF_EVT_DROPPED, 2);
    end
    @(negedge clk);
    router_pf_issue  <= '0;
    router_pf_drop   <= '0;
    slice_pf         <= '0;
    slice_pf_timeout <= '0;
  endtask

  task automatic test_pf_counters();
    logic [31:0] value;
    longint reported;
    string names[PF_COUNTERS] = '{
        "MND_PF_CNT_ISSUED",
        "MND_PF_CNT_PRESENT",
        "MND_PF_CNT_FILLED",
        "MND_PF_CNT_DROPPED",
        "MND_PF_CNT_USEFUL"
    };

    for (int unsigned counter = 0; counter < PF_COUNTERS; counter++) begin
      write(pf_reg(2, names[counter]), 0);
      write(pf_reg(3, names[counter]), 0);
    end

    // An event in cycle t is counted for a read with its setup phase in t + 2
    for (int unsigned delay = 1; delay <= 2; delay++) begin
      write(pf_reg(3, "MND_PF_CNT_USEFUL"), 0);
      reported = cycle;
      slice_pf[NUM_SLICES-1] <= pf_record(PF_EVT_USEFUL_MERGE, 3);
      @(negedge clk);
      slice_pf[NUM_SLICES-1] <= '0;
      reach(reported + delay);
      read(pf_reg(3, "MND_PF_CNT_USEFUL"), value);
      expect_field($sformatf("PF_USEFUL, setup %0d cycle(s) after the event", delay), value,
                   delay - 1);
    end

    // Every event of a cycle counts
    pf_all_sources(PF_EVT_DROPPED);
    pf_all_sources(PF_EVT_PRESENT);
    pf_all_sources(PF_EVT_FILLED);
    pf_all_sources(PF_EVT_USEFUL_HIT);
    pf_all_sources(PF_EVT_USEFUL_MERGE);
    idle(2);
    read(pf_reg(2, "MND_PF_CNT_ISSUED"), value);
    expect_field("PF_ISSUED after five full cycles", value, 5 * NUM_PORTS);
    read(pf_reg(2, "MND_PF_CNT_PRESENT"), value);
    expect_field("PF_PRESENT after one full cycle", value, NUM_SLICES);
    read(pf_reg(2, "MND_PF_CNT_FILLED"), value);
    expect_field("PF_FILLED after one full cycle", value, NUM_SLICES);
    read(pf_reg(2, "MND_PF_CNT_DROPPED"), value);
    expect_field("PF_DROPPED after five full cycles", value,
                 5 * (NUM_PORTS + NUM_SLICES) + NUM_SLICES);
    read(pf_reg(2, "MND_PF_CNT_USEFUL"), value);
    expect_field("PF_USEFUL after two full cycles", value, 2 * NUM_SLICES);
    read(pf_reg(3, "MND_PF_CNT_DROPPED"), value);
    expect_field("PF_DROPPED of another partition", value, 0);

    // A clear and an increment in the same cycle leave zero: the events of
    // cycle a - 1 reach the counter in the clear's access phase a
    fork
      pf_all_sources(PF_EVT_DROPPED);
      write(pf_reg(2, "MND_PF_CNT_DROPPED"), 32'hFFFF_FFFF, 4'h0);
    join
    idle(2);
    read(pf_reg(2, "MND_PF_CNT_DROPPED"), value);
    expect_field("PF_DROPPED after a clear with an increment", value, 0);

    // Non-secure reads and writes are refused
    begin
      logic error;
      transfer(1'b0, pf_reg(2, "MND_PF_CNT_ISSUED"), 0, 4'h0, 3'b010, value, error);
      if (!error || value != 0) tb_error("non-secure read of PF_ISSUED accepted");
      transfer(1'b1, pf_reg(2, "MND_PF_CNT_ISSUED"), 0, 4'hF, 3'b010, value, error);
      if (!error) tb_error("non-secure write of PF_ISSUED accepted");
      read(pf_reg(2, "MND_PF_CNT_ISSUED"), value);
      expect_field("PF_ISSUED after a refused clear", value, 6 * NUM_PORTS);
      transfer(1'b0, h("MND_PF_CNT_BASE") + 5 * 4, 0, 4'h0, 3'b000, value, error);
      if (!error) tb_error("read of the unmapped word after PF_USEFUL accepted");
    end
  endtask

  // ==========================================================================
  // Prefetches of the previous generation
  // ==========================================================================
  // A PART_EN write with its access phase in cycle a toggles GEN at the end of
  // cycle T = a + 1. A prefetch stamped in T is outstanding from T + 1, and a
  // unit's flag shows it from T + 2.
  task automatic test_pf_drain();
    logic   [31:0] value;
    longint        toggle_cycle;
    logic          old;
    longint        toggled_at;

    // DRAIN_BUSY from the cycle after the stamp, for each unit that may hold it
    for (int unit = 0; unit < 3; unit++) begin
      write(h("MND_CTRL"), cfg_bus.part_en ? 0 : h("MND_CTRL_PART_EN"));
      toggle_cycle = last_access + 1;
      old = cfg_bus.gen;
      fork
        begin
          reach(toggle_cycle + 2);
          case (unit)
            0: port_pf_gen_busy[NUM_PORTS-1][old] <= 1'b1;
            1: router_pf_gen_busy[old] <= 1'b1;
            default: slice_pf_gen_busy[NUM_SLICES-1][old] <= 1'b1;
          endcase
          reach(toggle_cycle + 8);
          port_pf_gen_busy   <= '0;
          router_pf_gen_busy <= '0;
          slice_pf_gen_busy  <= '0;
        end
        begin
          reach(toggle_cycle + 1);
          read(h("MND_STATUS"), value);
          expect_field("STATUS.DRAIN_BUSY in the cycle after the toggle", value & h(
                       "MND_STATUS_DRAIN_BUSY"), h("MND_STATUS_DRAIN_BUSY"));
          expect_field("STATUS.GEN in the cycle after the toggle", (value & h("MND_STATUS_GEN"
                       )) != 0, !old);
          repeat (3) begin
            read(h("MND_STATUS"), value);
            expect_field($sformatf(
                         "STATUS.DRAIN_BUSY with a prefetch held, setup in T + %0d",
                         last_setup - toggle_cycle
                         ), value & h("MND_STATUS_DRAIN_BUSY"), h("MND_STATUS_DRAIN_BUSY"));
          end
        end
      join
      reach(toggle_cycle + 9);
      read(h("MND_STATUS"), value);
      expect_field("STATUS.DRAIN_BUSY once the flags are clear", value & h("MND_STATUS_DRAIN_BUSY"),
                   0);
    end

    // A second change waits for the prefetch stamped before the first toggle,
    // although the flags of the cycle after the toggle are still clear
    for (int held = 1; held <= 4; held++) begin
      write(h("MND_CTRL"), cfg_bus.part_en ? 0 : h("MND_CTRL_PART_EN"));
      toggle_cycle = last_access + 1;
      old = cfg_bus.gen;
      toggled_at = 0;
      fork
        write(h("MND_CTRL"), cfg_bus.part_en ? 0 : h("MND_CTRL_PART_EN"));
        begin
          reach(toggle_cycle + 2);
          slice_pf_gen_busy[0][old] <= 1'b1;
          reach(toggle_cycle + 2 + held);
          slice_pf_gen_busy <= '0;
        end
        begin
          reach(toggle_cycle + 2);
          while (toggled_at == 0 && cycle < toggle_cycle + 20) begin
            #1;
            if (cfg_bus.gen === old) toggled_at = cycle;
            @(negedge clk);
          end
        end
      join
      // The prefetch was outstanding in cycles T + 1 to T + held, so the
      // second toggle is made no earlier than the end of T + held + 1
      if (toggled_at == 0) begin
        tb_error($sformatf("held %0d: second change never toggled GEN", held));
      end else if (toggled_at < toggle_cycle + held + 2) begin
        tb_error($sformatf(
                 "held %0d: GEN toggled back in cycle %0d, with a prefetch of two generations back held to cycle %0d",
                 held,
                 toggled_at,
                 toggle_cycle + held
                 ));
      end else if (toggled_at > toggle_cycle + held + 4) begin
        tb_error($sformatf(
                 "held %0d: GEN toggled back in cycle %0d, late after the drain in %0d",
                 held,
                 toggled_at,
                 toggle_cycle + held + 1
                 ));
      end
      idle(4);
    end

    // Without prefetches a second change toggles as before: the demand
    // flags are trusted from the second cycle after a toggle
    write(h("MND_CTRL"), cfg_bus.part_en ? 0 : h("MND_CTRL_PART_EN"));
    toggle_cycle = last_access + 1;
    old = cfg_bus.gen;
    toggled_at = 0;
    fork
      write(h("MND_CTRL"), cfg_bus.part_en ? 0 : h("MND_CTRL_PART_EN"));
      begin
        reach(toggle_cycle + 2);
        while (toggled_at == 0 && cycle < toggle_cycle + 20) begin
          #1;
          if (cfg_bus.gen === old) toggled_at = cycle;
          @(negedge clk);
        end
      end
    join
    if (toggled_at != toggle_cycle + 3) begin
      tb_error($sformatf(
               "second toggle seen in cycle %0d, expected %0d", toggled_at, toggle_cycle + 3));
    end
    write(h("MND_CTRL"), 0);
    idle(6);
    wait_engine_idle();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    reset_block();
    test_init_done();
    test_pprot();
    test_irq_timing();
    test_errlog_clear_race();
    test_counters();
    test_epochs();
    test_reclaim_order();
    test_remap();
    test_prefetch_settings();
    test_pf_counters();
    test_pf_drain();
    idle(10);
    if (maint_done_rises < 5)
      tb_error($sformatf("MAINT_DONE rose only %0d times", maint_done_rises));
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", error_count);
    end
    $finish;
  end

endmodule
