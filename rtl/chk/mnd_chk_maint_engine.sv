// ============================================================================
// mnd_chk_maint_engine.sv : maintenance engine sequencing rules
// ============================================================================

module mnd_chk_maint_engine
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SLICES = DEF_SLICES
) (
    input logic clk,
    input logic rst_n,

    input logic maint_start,
    input logic maint_busy,
    input logic running,
    input logic maint_done,
    input logic remap_clean_start,
    input logic remap_clean_done,

    input logic           [NUM_SLICES-1:0] walker_valid,
    input logic           [NUM_SLICES-1:0] walker_ready,
    input logic           [NUM_SLICES-1:0] walker_done,
    input mnd_maint_cmd_t                  walker_cmd,
    input logic           [NUM_SLICES-1:0] concerned,
    input logic           [NUM_SLICES-1:0] sent,
    input logic           [NUM_SLICES-1:0] finished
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
  // Register file side
  // ==========================================================================
  a_start_when_free :
  assert property (@(posedge clk) disable iff (reset) maint_start |-> !maint_busy)
  else $error("maintenance start while the engine is busy");

  a_remap_when_free :
  assert property (@(posedge clk) disable iff (reset) remap_clean_start |-> !maint_busy)
  else $error("remap clean start while the engine is busy");

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (reset)
      maint_start || remap_clean_start |=> maint_busy)
  else $error("engine not busy after a start");

  a_one_done :
  assert property (@(posedge clk) disable iff (in_reset) !(maint_done && remap_clean_done))
  else $error("software and remap completion in one cycle");

  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (reset) $fell(
      maint_busy
  ) |-> maint_done || remap_clean_done)
  else $error("engine went idle without a completion");

  a_done_when_idle :
  assert property (@(posedge clk) disable iff (in_reset)
      maint_done || remap_clean_done |-> !running)
  else $error("completion while an operation still runs");

  // ==========================================================================
  // Walker channels
  // ==========================================================================
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    a_valid_held :
    assert property (@(posedge clk) disable iff (reset)
        walker_valid[slice] && !walker_ready[slice] |=> walker_valid[slice])
    else $error("command to walker %0d dropped before it was taken", slice);

    a_cmd_stable :
    assert property (@(posedge clk) disable iff (reset)
        walker_valid[slice] && !walker_ready[slice] |=> $stable(
        walker_cmd
    ))
    else $error("command to walker %0d changed while offered", slice);

    a_only_running :
    assert property (@(posedge clk) disable iff (in_reset) walker_valid[slice] |-> running)
    else $error("command to walker %0d with no operation in progress", slice);

    a_only_concerned :
    assert property (@(posedge clk) disable iff (in_reset) walker_valid[slice] |-> concerned[slice])
    else $error("command to walker %0d, which the operation does not concern", slice);

    a_done_after_send :
    assert property (@(posedge clk) disable iff (in_reset)
        walker_done[slice] |-> sent[slice] && !finished[slice])
    else $error("walker %0d done without a command in progress", slice);
  end

endmodule
