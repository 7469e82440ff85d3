// ============================================================================
// mnd_reg_counters.sv : event counters, error log and interrupt
// ============================================================================

module mnd_reg_counters
  import mnd_pkg::*;
  import mnd_reg_pkg::*;
#(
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

    // Counter selected by the APB address of the setup phase
    input  logic         [APB_ADDR_W-1:0] read_addr,
    output logic         [ COUNTER_W-1:0] counter_read,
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
  logic           [COUNTER_W-1:0] counter      [NUM_PARTS][COUNTERS];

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
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_offset = read_addr - COUNTER_BASE;

  always_comb begin
    counter_read = '0;
    if (int'(read_offset[4:2]) < COUNTERS) begin
      counter_read = counter[read_offset[7:5]][read_offset[4:2]];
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

endmodule
