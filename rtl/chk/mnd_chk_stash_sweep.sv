// ============================================================================
// mnd_chk_stash_sweep.sv : aging sweep pass and credit rules
// ============================================================================

module mnd_chk_stash_sweep
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SETS    = DEF_SETS,
    parameter int unsigned OUTSTANDING = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                       epoch_pulse_any,
    input logic                       inject_valid,
    input logic                       inject_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The whole record is passed; the checks read the sweep fields
    input mnd_inject_t                inject_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       visited,
    input logic                       active,
    input logic                       pass_start,
    input logic [$clog2(OUTSTANDING+1)-1:0] credit
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  logic accepted;

  assign accepted = inject_valid & inject_ready;

  // ==========================================================================
  // Operations
  // ==========================================================================
  a_sweep_op :
  assert property (@(posedge clk) disable iff (reset)
      inject_valid |-> inject_op.op == OP_SWEEP && inject_op.sweep_parts != '0)
  else $error("sweep offers an operation that is not a sweep of some partition");

  a_set_in_range :
  assert property (@(posedge clk) disable iff (reset)
      inject_valid |-> 32'(inject_op.set) < NUM_SETS)
  else $error("sweep set %0d beyond the build", inject_op.set);

  // Sets in order, one operation each, the partitions fixed for the pass
  a_next_set :
  assert property (@(posedge clk) disable iff (reset)
      accepted && 32'(inject_op.set) != NUM_SETS - 1 |=>
      inject_op.set == SET_W'($past(inject_op.set) + 1'b1))
  else $error("sweep skipped or repeated a set");

  a_set_held :
  assert property (@(posedge clk) disable iff (reset)
      !accepted && !pass_start |=> $stable(inject_op.set))
  else $error("sweep set moved without an accepted operation");

  a_pass_end :
  assert property (@(posedge clk) disable iff (reset)
      accepted && 32'(inject_op.set) == NUM_SETS - 1 |=> !active)
  else $error("sweep pass ran past the last set");

  a_parts_fixed :
  assert property (@(posedge clk) disable iff (reset)
      active && !pass_start && $past(active) && !$past(pass_start) |->
      $stable(inject_op.sweep_parts))
  else $error("sweep partitions changed during a pass");

  a_pass_starts_at_zero :
  assert property (@(posedge clk) disable iff (reset)
      pass_start |=> inject_op.set == '0)
  else $error("sweep pass did not start at set 0");

  // ==========================================================================
  // Credit
  // ==========================================================================
  a_credit_bound :
  assert property (@(posedge clk) disable iff (reset) 32'(credit) <= OUTSTANDING)
  else $error("sweep holds %0d operations in the scheduler", credit);

  a_no_offer_without_credit :
  assert property (@(posedge clk) disable iff (reset)
      32'(credit) == OUTSTANDING |-> !inject_valid)
  else $error("sweep offered with every credit taken");

  a_visit_has_credit :
  assert property (@(posedge clk) disable iff (reset) visited |-> credit != '0)
  else $error("sweep visit recorded that the sweep did not offer");

  // ==========================================================================
  // Progress
  // ==========================================================================
  // A boundary always leads to a pass: one is running or starts next cycle
  a_boundary_taken :
  assert property (@(posedge clk) disable iff (reset)
      epoch_pulse_any |=> active || pass_start)
  else $error("epoch boundary left without a sweep pass");

  c_pulse_during_pass :
  cover property (@(posedge clk) disable iff (reset) active && epoch_pulse_any);

  c_credit_full :
  cover property (@(posedge clk) disable iff (reset) 32'(credit) == OUTSTANDING);

endmodule
