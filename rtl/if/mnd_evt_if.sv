// ============================================================================
// mnd_evt_if.sv : slice counter and error events to the register file
// ============================================================================

interface mnd_evt_if;
  import mnd_pkg::*;

  mnd_count_evt_t                                       count;

  // First error record of the cycle for the log, and all of them counted
  mnd_err_evt_t                                         err;
  mnd_err_sum_t                                         err_sum;

  logic                                                 init_done;

  // Prefetch outcome leaving S5, prefetch dropped by the FIFO, and the
  // generations of the prefetches held in the FIFO and S1 to S4
  mnd_pf_evt_t                                          pf;
  mnd_pf_evt_t                                          pf_timeout;
  logic           [1:0]                                 pf_gen_busy;

  // Poison table state for STATUS and readback
  logic                                                 poison_full;
  logic           [POISON_ENTRIES-1:0]                  poison_valid;
  logic           [POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] poison_line;

  modport slice(
      output count,
      output err,
      output err_sum,
      output init_done,
      output pf,
      output pf_timeout,
      output pf_gen_busy,
      output poison_full,
      output poison_valid,
      output poison_line
  );
  modport regfile(
      input count,
      input err,
      input err_sum,
      input init_done,
      input pf,
      input pf_timeout,
      input pf_gen_busy,
      input poison_full,
      input poison_valid,
      input poison_line
  );
endinterface
