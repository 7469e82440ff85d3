// ============================================================================
// mnd_chk_walker.sv : slice walker handshakes and bookkeeping
// ============================================================================

module mnd_chk_walker
  import mnd_pkg::*;
#(
    parameter int unsigned WALK_DEPTH = 3
) (
    input logic clk,
    input logic rst_n,

    // Command channel
    input logic maint_valid,
    input logic maint_ready,
    input logic maint_done,
    input logic idle,

    // Offers to the scheduler and results from S5
    input logic                                      offer_valid,
    input logic                                      offer_ready,
    input mnd_op_e                                   offer_op,
    input logic                                      result_valid,
    input logic                                      result_again,
    input logic           [$clog2(WALK_DEPTH+1)-1:0] tokens,
    input logic                                      revisit_full,
    input mnd_maint_sel_t                            sel
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  // Rules on one cycle's values also run in the two edges after a reset,
  // because a wrong reset value can show only there. They compare no value
  // with an earlier cycle, so a short reset cannot mix the reset state with
  // the state before it.
  logic in_reset;

  mnd_chk_reset_window #(
      .EDGES_AFTER(0)
  ) u_reset_level (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(in_reset)
  );

  // ==========================================================================
  // Command channel
  // ==========================================================================
  a_ready_only_idle :
  assert property (@(posedge clk) disable iff (in_reset) maint_ready == idle)
  else $error("walker ready while a walk runs");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (reset) maint_done |=> !maint_done)
  else $error("walker done held for more than one cycle");

  a_done_ends_walk :
  assert property (@(posedge clk) disable iff (in_reset) maint_done |-> idle)
  else $error("walker done while still walking");

  a_no_done_when_idle_before :
  assert property (@(posedge clk) disable iff (reset) idle && !maint_valid |=> !maint_done)
  else $error("walker done without a walk");

  a_selection_held :
  assert property (@(posedge clk) disable iff (reset) !idle && !$past(idle) |-> $stable(sel))
  else $error("walk selection changed during the walk");

  // ==========================================================================
  // Operations
  // ==========================================================================
  a_offer_is_maint :
  assert property (@(posedge clk) disable iff (in_reset) offer_valid |-> offer_op == OP_MAINT)
  else $error("walker offered an operation other than maintenance");

  a_no_offer_idle :
  assert property (@(posedge clk) disable iff (in_reset) idle |-> !offer_valid)
  else $error("walker offered an operation with no walk");

  a_no_result_idle :
  assert property (@(posedge clk) disable iff (in_reset) idle |-> !result_valid)
  else $error("maintenance result with no walk");

  a_tokens_bounded :
  assert property (@(posedge clk) disable iff (in_reset) 32'(tokens) <= WALK_DEPTH)
  else $error("walker holds %0d operations, more than %0d", tokens, WALK_DEPTH);

  a_revisit_room :
  assert property (@(posedge clk) disable iff (in_reset)
      result_valid && result_again |-> !revisit_full)
  else $error("revisit queue full when a set came back");

  a_offer_counted :
  assert property (@(posedge clk) disable iff (in_reset)
      offer_valid && offer_ready |-> tokens != '0)
  else $error("operation accepted with no token held");

endmodule
