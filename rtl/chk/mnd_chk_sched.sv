// ============================================================================
// mnd_chk_sched.sv : slice scheduler rules
// ============================================================================

module mnd_chk_sched
  import mnd_pkg::*;
#(
    parameter  int unsigned SLOTS       = 44,
    parameter  int unsigned CLASS_SLOTS = 12,
    parameter  int unsigned WAIT_BOUND  = 64,
    localparam int unsigned SLOT_W      = $clog2(SLOTS)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        init_done,
    // Arrivals and credits
    input logic                        arrival_valid,
    input logic                        arrival_slot_found,
    input logic [NUM_CLASSES-1:0]      arrival_class_onehot,
    input logic [NUM_CLASSES-1:0]      credit,
    // Issue
    input logic                        issue_valid,
    input logic [     SLOT_W-1:0]      issue_slot,
    input logic                        bypass,
    input logic                        issue_pick,
    input logic                        take_valid,
    input logic [     PORT_W-1:0]      take_port,
    input logic                        take_read,
    input logic [  MAX_PORTS-1:0]      rd_space,
    input logic [  MAX_PORTS-1:0]      wr_space,
    input logic [      SLOTS-1:0]      pick_onehot,
    input logic [      SLOTS-1:0]      next_onehot,
    input logic                        prefetch_issue,
    // Slot states
    input logic [      SLOTS-1:0][2:0] slot_state,
    input logic [NUM_CLASSES-1:0][7:0] held_count,
    input logic [NUM_CLASSES-1:0][7:0] queued_count,
    input logic [      SLOTS-1:0]      slot_can_issue,
    // S4 outcome
    input logic                        decide_valid,
    input logic [     SLOT_W-1:0]      decide_slot,
    input logic                        decide_replay,
    input logic                        decide_park
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  // ==========================================================================
  // Slot state decode
  // ==========================================================================
  // Encoding of the scheduler's slot states
  localparam logic [2:0] FREE = 3'd0;
  localparam logic [2:0] QUEUED = 3'd1;
  localparam logic [2:0] ISSUED = 3'd2;
  localparam logic [2:0] REPLAY = 3'd3;
  localparam logic [2:0] REPLAY_ISSUED = 3'd4;
  localparam logic [2:0] WOKEN = 3'd6;
  localparam logic [2:0] WOKEN_ISSUED = 3'd7;

  logic [SLOTS-1:0] slot_free;
  logic [SLOTS-1:0] slot_queued;
  logic [SLOTS-1:0] slot_issuable;
  logic [SLOTS-1:0] slot_in_pipe;

  for (genvar i = 0; i < SLOTS; i++) begin : g_decode
    assign slot_free[i] = (slot_state[i] == FREE);
    assign slot_queued[i] = (slot_state[i] == QUEUED);
    assign slot_issuable[i] = (slot_state[i] == QUEUED) | (slot_state[i] == REPLAY) |
        (slot_state[i] == WOKEN);
    assign slot_in_pipe[i]  = (slot_state[i] == ISSUED) | (slot_state[i] == REPLAY_ISSUED) |
        (slot_state[i] == WOKEN_ISSUED);
  end

  // ==========================================================================
  // Issue rules
  // ==========================================================================
  a_no_issue_before_init :
  assert property (@(posedge clk) disable iff (reset) issue_valid |-> init_done)
  else $error("issue before the initialization sweep finished");

  a_one_issue_source :
  assert property (@(posedge clk) disable iff (reset) !(bypass && issue_pick))
  else $error("bypass and pool pick issued together");

  a_issue_from_eligible :
  assert property (@(posedge clk) disable iff (reset) issue_pick |-> slot_issuable[issue_slot])
  else $error("slot %0d issued from a state that cannot issue", issue_slot);

  a_bypass_into_free :
  assert property (@(posedge clk) disable iff (reset) bypass |-> slot_free[issue_slot])
  else $error("bypass issued into occupied slot %0d", issue_slot);

  a_take_with_space :
  assert property (@(posedge clk) disable iff (reset)
      take_valid |-> (take_read ? rd_space[take_port] : wr_space[take_port]))
  else $error("response space taken for port %0d without space", take_port);

  a_take_only_on_issue :
  assert property (@(posedge clk) disable iff (reset) take_valid |-> issue_valid)
  else $error("response space taken without an issue");

  // ==========================================================================
  // Prefetch issue
  // ==========================================================================
  // A slot that could issue in a cycle is picked for the next one, so a
  // prefetch may take S1 only when no slot could issue in the cycle before,
  // other than the one that left then, and no arrival bypasses now.
  logic [SLOTS-1:0] slot_eligible;
  logic [SLOTS-1:0] slot_left;
  logic [      3:0] prefetch_stage;

  for (genvar i = 0; i < SLOTS; i++) begin : g_eligible
    assign slot_eligible[i] = slot_can_issue[i] & (slot_issuable[i] | (decide_valid &
        decide_replay & (decide_slot == SLOT_W'(i))));
    assign slot_left[i] = issue_pick & pick_onehot[i];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefetch_stage <= '0;
    end else begin
      prefetch_stage <= {prefetch_stage[2:0], prefetch_issue};
    end
  end

  a_prefetch_last :
  assert property (@(posedge clk) disable iff (reset)
      prefetch_issue |-> !bypass && !issue_pick && ($past(
      slot_eligible & ~slot_left
  ) == '0))
  else $error("prefetch issued while another operation was eligible");

  a_prefetch_takes_no_space :
  assert property (@(posedge clk) disable iff (reset) prefetch_issue |-> !take_valid)
  else $error("prefetch took response space");

  // S5 of a prefetch decides no slot
  a_prefetch_no_decide :
  assert property (@(posedge clk) disable iff (reset) prefetch_stage[3] |-> !decide_valid)
  else $error("S5 of a prefetch sent a slot decision");

  // ==========================================================================
  // Arrivals and credits
  // ==========================================================================
  a_arrival_has_slot :
  assert property (@(posedge clk) disable iff (reset) arrival_valid |-> arrival_slot_found)
  else $error("arrival found its class group full");

  a_arrival_class_onehot :
  assert property (@(posedge clk) disable iff (reset) arrival_valid |-> $onehot(
      arrival_class_onehot
  ))
  else $error("arrival class is not one-hot");

  a_credit_onehot :
  assert property (@(posedge clk) disable iff (reset) $onehot0(credit))
  else $error("more than one credit returned in a cycle");

  // Requests of one class not yet credited back never exceed the queue depth
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_credit
    int unsigned uncredited;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        uncredited <= 0;
      end else begin
        uncredited <= uncredited + 32'(arrival_valid & arrival_class_onehot[c]) - 32'(credit[c]);
      end
    end

    a_credits_in_range :
    assert property (@(posedge clk) disable iff (reset) uncredited <= SLICE_QUEUE_DEPTH)
    else $error("class %0d holds %0d requests without credit", c, uncredited);
  end

  // ==========================================================================
  // Pick and slot states
  // ==========================================================================
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (reset) $onehot0(pick_onehot))
  else $error("registered pick is not one-hot");

  a_next_onehot :
  assert property (@(posedge clk) disable iff (reset) $onehot0(next_onehot))
  else $error("next pick is not one-hot");

  a_decide_in_pipe :
  assert property (@(posedge clk) disable iff (reset) decide_valid |-> slot_in_pipe[decide_slot])
  else $error("S4 decided slot %0d that is not in the pipeline", decide_slot);

  a_decide_single :
  assert property (@(posedge clk) disable iff (reset)
      decide_valid |-> !(decide_replay && decide_park))
  else $error("S4 both replayed and parked slot %0d", decide_slot);

  // Class counters agree with the slot states
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_count
    int unsigned held;
    int unsigned queued;

    always_comb begin
      held   = 0;
      queued = 0;
      for (int i = c * CLASS_SLOTS; i < (c + 1) * CLASS_SLOTS; i++) begin
        if (slot_state[i] == QUEUED) queued++;
        else if (slot_state[i] != FREE) held++;
      end
    end

    a_held_count :
    assert property (@(posedge clk) disable iff (reset) held_count[c] == 8'(held))
    else $error("class %0d held count %0d, slots say %0d", c, held_count[c], held);

    a_queued_count :
    assert property (@(posedge clk) disable iff (reset) queued_count[c] == 8'(queued))
    else $error("class %0d queued count %0d, slots say %0d", c, queued_count[c], queued);
  end

  // ==========================================================================
  // Wait bound
  // ==========================================================================
  // Cycles that a queued slot spends able to issue are counted; a slot that
  // could proceed must leave the queue within WAIT_BOUND of them.
  for (genvar i = 0; i < SLOTS; i++) begin : g_wait
    int unsigned waited;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waited <= 0;
      end else if (!slot_queued[i]) begin
        waited <= 0;
      end else if (slot_can_issue[i]) begin
        waited <= waited + 1;
      end
    end

    a_wait_bound :
    assert property (@(posedge clk) disable iff (reset) waited <= WAIT_BOUND)
    else $error("slot %0d waited %0d cycles able to issue", i, waited);
  end

endmodule
