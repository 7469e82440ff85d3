// ============================================================================
// mnd_reg_counters.sv : event counters, error log and interrupt
// ============================================================================

module mnd_reg_counters
  import mnd_pkg::*;
  import mnd_reg_pkg::*;
#(
    parameter int unsigned NUM_PORTS     = DEF_PORTS,
    parameter int unsigned NUM_SLICES    = DEF_SLICES,
    parameter int unsigned NUM_MEM_PORTS = DEF_MEM_PORTS
) (
    input logic clk,
    input logic rst_n,

    mnd_reg_write_if.target reg_write,

    // Slice events
    input mnd_count_evt_t [   NUM_SLICES-1:0] count_evt,
    input mnd_err_evt_t   [   NUM_SLICES-1:0] err_evt,
    input mnd_err_sum_t   [   NUM_SLICES-1:0] err_sum,
    input logic           [   NUM_SLICES-1:0] slice_poison_full,
    input mnd_mem_err_t   [NUM_MEM_PORTS-1:0] mem_err,
    input logic                               maint_done_irq,

    // Prefetch events
    input mnd_pf_evt_t [ NUM_PORTS-1:0] router_pf_issue,
    input mnd_pf_evt_t [ NUM_PORTS-1:0] router_pf_drop,
    input mnd_pf_evt_t [NUM_SLICES-1:0] slice_pf,
    input mnd_pf_evt_t [NUM_SLICES-1:0] slice_pf_timeout,

    // Counter selected by the APB address of the setup phase
    input  logic         [APB_ADDR_W-1:0] read_addr,
    output logic         [ COUNTER_W-1:0] counter_read,
    output logic         [ COUNTER_W-1:0] pf_counter_read,
    output mnd_err_evt_t                  errlog,
    output logic         [   SLICE_W-1:0] errlog_slice,
    output logic                          errlog_overflow,
    output logic         [     IRQ_W-1:0] irq_status,
    output logic         [     IRQ_W-1:0] irq_enable,
    output logic                          irq
);

  // A slice counts at most ERR_SOURCES errors in a cycle
  localparam int unsigned INCREMENT_W = $clog2(NUM_SLICES * ERR_SOURCES + 1);

  // Writes here act on whole registers, so the byte strobes are not read
  /* verilator lint_off UNUSEDSIGNAL */
  mnd_reg_write_t                 write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           write_strobe;

  // Kept unpacked so that a counter update touches its own word only
  logic           [COUNTER_W-1:0] counter      [NUM_PARTS][   COUNTERS];
  logic           [COUNTER_W-1:0] pf_counter   [NUM_PARTS][PF_COUNTERS];

  assign write        = reg_write.write;
  assign write_strobe = write.valid;

  // ==========================================================================
  // Event registers
  // ==========================================================================

  mnd_count_evt_t [NUM_SLICES-1:0] count_evt_q;
  mnd_err_evt_t [NUM_SLICES-1:0] err_evt_q;
  mnd_err_sum_t [NUM_SLICES-1:0] err_sum_q;
  mnd_mem_err_t [NUM_MEM_PORTS-1:0] mem_err_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_evt_q <= '0;
      err_evt_q   <= '0;
      err_sum_q   <= '0;
      mem_err_q   <= '0;
    end else begin
      count_evt_q <= count_evt;
      err_evt_q   <= err_evt;
      err_sum_q   <= err_sum;
      mem_err_q   <= mem_err;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [INCREMENT_W-1:0] increment[NUM_PARTS][COUNTERS];

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      for (int unsigned index = 0; index < COUNTERS; index++) begin
        increment[part][index] = '0;
      end
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        if (count_evt_q[slice].valid && count_evt_q[slice].part == PART_W'(part)) begin
          increment[part][CNT_HIT] += INCREMENT_W'(count_evt_q[slice].hit);
          increment[part][CNT_MISS] += INCREMENT_W'(count_evt_q[slice].miss);
          increment[part][CNT_BYPASS] += INCREMENT_W'(count_evt_q[slice].bypass);
          increment[part][CNT_PROT_OVF] += INCREMENT_W'(count_evt_q[slice].prot_overflow);
        end
        increment[part][CNT_ERR_CORR] += INCREMENT_W'(err_sum_q[slice].corrected[part]);
        increment[part][CNT_ERR_UNCORR] += INCREMENT_W'(err_sum_q[slice].uncorrectable[part]);
      end
    end
  end

  // Saturating add
  // An increment is at most NUM_SLICES * ERR_SOURCES, so only the low bits
  // take a full add.
  // The upper bits are incremented ahead and picked by its carry, which keeps
  // the 32-bit carry off the path from the event registers.
  localparam int unsigned LOW_W = INCREMENT_W;

  logic [COUNTER_W-LOW_W-1:0] upper_next[NUM_PARTS][COUNTERS];
  logic                       upper_full[NUM_PARTS][COUNTERS];

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      for (int unsigned index = 0; index < COUNTERS; index++) begin
        upper_next[part][index] = counter[part][index][COUNTER_W-1:LOW_W] + 1'b1;
        upper_full[part][index] = &counter[part][index][COUNTER_W-1:LOW_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        for (int unsigned index = 0; index < COUNTERS; index++) begin
          counter[part][index] <= '0;
        end
      end
    end else begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        for (int unsigned index = 0; index < COUNTERS; index++) begin
          logic [LOW_W:0] low_sum;
          low_sum = {1'b0, counter[part][index][LOW_W-1:0]} + (LOW_W + 1)'(increment[part][index]);
          if (write_strobe && write.addr == COUNTER_BASE + APB_ADDR_W'(part * 32 + index * 4)) begin
            counter[part][index] <= '0;
          end else if (low_sum[LOW_W] && upper_full[part][index]) begin
            counter[part][index] <= '1;
          end else if (low_sum[LOW_W]) begin
            counter[part][index] <= {upper_next[part][index], low_sum[LOW_W-1:0]};
          end else begin
            counter[part][index] <= {counter[part][index][COUNTER_W-1:LOW_W], low_sum[LOW_W-1:0]};
          end
        end
      end
    end
  end

  // Read select
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_ADDR_W-1:0] read_offset;
  logic [APB_ADDR_W-1:0] pf_read_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_offset    = read_addr - COUNTER_BASE;
  assign pf_read_offset = read_addr - PF_COUNTER_BASE;

  always_comb begin
    counter_read = '0;
    if (int'(read_offset[4:2]) < COUNTERS) begin
      counter_read = counter[read_offset[7:5]][read_offset[4:2]];
    end
    pf_counter_read = '0;
    if (int'(pf_read_offset[4:2]) < PF_COUNTERS) begin
      pf_counter_read = pf_counter[pf_read_offset[7:5]][pf_read_offset[4:2]];
    end
  end

  // ==========================================================================
  // Prefetch counters
  // ==========================================================================

  // Per cycle at most NUM_PORTS issues, NUM_PORTS + 2 * NUM_SLICES drops and
  // NUM_SLICES of each slice outcome
  localparam int unsigned ISSUED_N = NUM_PORTS;
  localparam int unsigned DROPPED_N = NUM_PORTS + 2 * NUM_SLICES;
  localparam int unsigned OUTCOME_N = NUM_SLICES;
  localparam int unsigned PF_INCREMENT_W = $clog2(DROPPED_N + 1);
  localparam int unsigned PF_LOW_W = PF_INCREMENT_W;

  // Event registers
  mnd_pf_evt_t [ NUM_PORTS-1:0] pf_issue_q;
  mnd_pf_evt_t [ NUM_PORTS-1:0] pf_drop_q;
  mnd_pf_evt_t [NUM_SLICES-1:0] pf_slice_q;
  mnd_pf_evt_t [NUM_SLICES-1:0] pf_timeout_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_issue_q   <= '0;
      pf_drop_q    <= '0;
      pf_slice_q   <= '0;
      pf_timeout_q <= '0;
    end else begin
      pf_issue_q   <= router_pf_issue;
      pf_drop_q    <= router_pf_drop;
      pf_slice_q   <= slice_pf;
      pf_timeout_q <= slice_pf_timeout;
    end
  end

  // Events per partition and counter
  logic [NUM_PARTS-1:0][ ISSUED_N-1:0] issued_hit;
  logic [NUM_PARTS-1:0][DROPPED_N-1:0] dropped_hit;
  logic [NUM_PARTS-1:0][OUTCOME_N-1:0] present_hit;
  logic [NUM_PARTS-1:0][OUTCOME_N-1:0] filled_hit;
  logic [NUM_PARTS-1:0][OUTCOME_N-1:0] useful_hit;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        issued_hit[part][port]  = pf_issue_q[port].valid && pf_issue_q[port].part == PART_W'(part);
        dropped_hit[part][port] = pf_drop_q[port].valid && pf_drop_q[port].part == PART_W'(part);
      end
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        logic slice_part;
        slice_part = pf_slice_q[slice].valid && pf_slice_q[slice].part == PART_W'(part);
        present_hit[part][slice] = slice_part && pf_slice_q[slice].kind == PF_EVT_PRESENT;
        filled_hit[part][slice] = slice_part && pf_slice_q[slice].kind == PF_EVT_FILLED;
        useful_hit[part][slice] = slice_part && (pf_slice_q[slice].kind == PF_EVT_USEFUL_HIT ||
                                                 pf_slice_q[slice].kind == PF_EVT_USEFUL_MERGE);
        dropped_hit[part][NUM_PORTS+slice] = slice_part && pf_slice_q[slice].kind == PF_EVT_DROPPED;
        dropped_hit[part][NUM_PORTS+NUM_SLICES+slice] =
            pf_timeout_q[slice].valid && pf_timeout_q[slice].part == PART_W'(part);
      end
    end
  end

  // Adder trees
  logic [PF_INCREMENT_W-1:0] pf_increment[NUM_PARTS][PF_COUNTERS];

  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_pf_sum
    logic [ $clog2(ISSUED_N+1)-1:0] issued_count;
    logic [$clog2(DROPPED_N+1)-1:0] dropped_count;
    logic [$clog2(OUTCOME_N+1)-1:0] present_count;
    logic [$clog2(OUTCOME_N+1)-1:0] filled_count;
    logic [$clog2(OUTCOME_N+1)-1:0] useful_count;

    mnd_popcount #(
        .N(ISSUED_N)
    ) u_issued (
        .bits (issued_hit[part]),
        .count(issued_count)
    );

    mnd_popcount #(
        .N(DROPPED_N)
    ) u_dropped (
        .bits (dropped_hit[part]),
        .count(dropped_count)
    );

    mnd_popcount #(
        .N(OUTCOME_N)
    ) u_present (
        .bits (present_hit[part]),
        .count(present_count)
    );

    mnd_popcount #(
        .N(OUTCOME_N)
    ) u_filled (
        .bits (filled_hit[part]),
        .count(filled_count)
    );

    mnd_popcount #(
        .N(OUTCOME_N)
    ) u_useful (
        .bits (useful_hit[part]),
        .count(useful_count)
    );

    assign pf_increment[part][PF_CNT_ISSUED]  = PF_INCREMENT_W'(issued_count);
    assign pf_increment[part][PF_CNT_PRESENT] = PF_INCREMENT_W'(present_count);
    assign pf_increment[part][PF_CNT_FILLED]  = PF_INCREMENT_W'(filled_count);
    assign pf_increment[part][PF_CNT_DROPPED] = PF_INCREMENT_W'(dropped_count);
    assign pf_increment[part][PF_CNT_USEFUL]  = PF_INCREMENT_W'(useful_count);
  end

  // Saturating add, split as for the counters above
  logic [COUNTER_W-PF_LOW_W-1:0] pf_upper_next[NUM_PARTS][PF_COUNTERS];
  logic                          pf_upper_full[NUM_PARTS][PF_COUNTERS];

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      for (int unsigned index = 0; index < PF_COUNTERS; index++) begin
        pf_upper_next[part][index] = pf_counter[part][index][COUNTER_W-1:PF_LOW_W] + 1'b1;
        pf_upper_full[part][index] = &pf_counter[part][index][COUNTER_W-1:PF_LOW_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        for (int unsigned index = 0; index < PF_COUNTERS; index++) begin
          pf_counter[part][index] <= '0;
        end
      end
    end else begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        for (int unsigned index = 0; index < PF_COUNTERS; index++) begin
          logic [PF_LOW_W:0] low_sum;
          low_sum = {1'b0, pf_counter[part][index][PF_LOW_W-1:0]} +
              (PF_LOW_W + 1)'(pf_increment[part][index]);
          if (write_strobe &&
              write.addr == PF_COUNTER_BASE + APB_ADDR_W'(part * 32 + index * 4)) begin
            pf_counter[part][index] <= '0;
          end else if (low_sum[PF_LOW_W] && pf_upper_full[part][index]) begin
            pf_counter[part][index] <= '1;
          end else if (low_sum[PF_LOW_W]) begin
            pf_counter[part][index] <= {pf_upper_next[part][index], low_sum[PF_LOW_W-1:0]};
          end else begin
            pf_counter[part][index] <= {
              pf_counter[part][index][COUNTER_W-1:PF_LOW_W], low_sum[PF_LOW_W-1:0]
            };
          end
        end
      end
    end
  end

  // ==========================================================================
  // Error log and interrupt
  // ==========================================================================

  // The log holds the first record of the lowest slice, or when no slice
  // reports, that of the lowest memory port. A second source, or a source
  // that reported several errors in the cycle, sets the overflow.
  logic                         err_any;
  logic         [  SLICE_W-1:0] err_first_slice;
  logic                         err_several;
  logic         [ERR_KINDS-1:0] err_kinds;
  logic                         mem_any;
  logic         [  SLICE_W-1:0] mem_first_slice;
  mnd_err_evt_t                 log_record;
  logic         [  SLICE_W-1:0] log_slice;
  logic                         log_any;
  logic         [    IRQ_W-1:0] irq_set;

  always_comb begin
    err_first_slice = '0;
    err_any         = 1'b0;
    err_several     = 1'b0;
    err_kinds       = '0;
    mem_any         = 1'b0;
    mem_first_slice = '0;
    irq_set         = '0;
    for (int slice = NUM_SLICES - 1; slice >= 0; slice--) begin
      if (err_evt_q[slice].valid) begin
        err_several     = err_any;
        err_any         = 1'b1;
        err_first_slice = SLICE_W'(slice);
      end
    end
    for (int port = NUM_MEM_PORTS - 1; port >= 0; port--) begin
      if (mem_err_q[port].valid) begin
        err_several     = err_several | err_any | mem_any | mem_err_q[port].several;
        mem_any         = 1'b1;
        mem_first_slice = mem_err_q[port].slice;
      end
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      if (err_sum_q[slice].several) begin
        err_several = 1'b1;
      end
      err_kinds |= err_sum_q[slice].kinds;
    end

    // Memory port records carry the slice of the response's ID only
    log_any    = err_any | mem_any;
    log_record = err_evt_q[err_first_slice];
    log_slice  = err_first_slice;
    if (!err_any) begin
      log_record       = '0;
      log_record.valid = mem_any;
      log_record.kind  = ERR_MEM_RESP;
      log_slice        = mem_first_slice;
    end

    irq_set[IRQ_ERR_UNCORR] = err_kinds[ERR_DATA_UNCORR_DIRTY] | err_kinds[ERR_TAG_UNCORR] |
        err_kinds[ERR_POISON_ENTER];
    irq_set[IRQ_LOST_DATA] = err_kinds[ERR_WB_RESP] | err_kinds[ERR_MERGE_LOST];
    irq_set[IRQ_POISON_FULL] = err_kinds[ERR_POISON_FULL];
    irq_set[IRQ_MEM_RESP] = mem_any;
    if (|slice_poison_full) begin
      irq_set[IRQ_POISON_FULL] = 1'b1;
    end
    if (maint_done_irq) begin
      irq_set[IRQ_MAINT_DONE] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      errlog_overflow <= 1'b0;
      errlog          <= '0;
      errlog_slice    <= '0;
      irq_status      <= '0;
      irq_enable      <= '0;
    end else begin
      // An error that arrives with the clear is held as the first one after
      // it, so that the clear never loses an error the log could take.
      if (write_strobe && write.addr == ADDR_ERRLOG_STATUS && write.data[0]) begin
        if (log_any) begin
          errlog          <= log_record;
          errlog_slice    <= log_slice;
          errlog_overflow <= err_several;
        end else begin
          errlog.valid    <= 1'b0;
          errlog_overflow <= 1'b0;
        end
      end else if (log_any) begin
        if (!errlog.valid) begin
          errlog          <= log_record;
          errlog_slice    <= log_slice;
          errlog_overflow <= err_several;
        end else begin
          errlog_overflow <= 1'b1;
        end
      end

      if (write_strobe && write.addr == ADDR_IRQ_STATUS) begin
        irq_status <= (irq_status & ~write.data[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status <= irq_status | irq_set;
      end

      if (write_strobe && write.addr == ADDR_IRQ_ENABLE) begin
        irq_enable <= IRQ_W'(merge_word(32'(irq_enable), write.data, write.mask));
      end
    end
  end

  assign irq = |(irq_status & irq_enable);

  // ==========================================================================
  // Unused
  // ==========================================================================

  // Drop reasons are for the slices' own records, and the router and time-out
  // events count by their source alone
  logic unused;
  assign unused = ^{pf_issue_q, pf_drop_q, pf_timeout_q, pf_slice_q};

endmodule
