// ============================================================================
// mnd_sched_pick.sv : next pick of the slot pool, registered
// ============================================================================

module mnd_sched_pick
  import mnd_pkg::*;
#(
    parameter  int unsigned SLOTS        = 44,
    parameter  int unsigned CLASS_SLOTS  = 12,
    parameter  int unsigned INJECT_SLOTS = 8,
    localparam int unsigned SLOT_W       = $clog2(SLOTS)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Slot states
    input  logic             [      SLOTS-1:0]             is_aged,
    input  logic             [      SLOTS-1:0]             is_queued,
    input  logic             [      SLOTS-1:0]             is_replay,
    input  logic             [      SLOTS-1:0]             is_woken,
    input  logic             [      SLOTS-1:0]             is_fixup,
    input  logic             [      SLOTS-1:0]             space_ok,
    input  logic             [NUM_CLASSES-1:0]             hold_ok,
    // older[j][i]: slot j arrived before slot i
    input  logic             [      SLOTS-1:0]             older          [SLOTS],
    // Issue fields of each slot
    input  logic             [      SLOTS-1:0]             slot_write,
    input  logic             [      SLOTS-1:0][PORT_W-1:0] slot_port,
    input  logic             [      SLOTS-1:0][ SET_W-1:0] slot_set,
    // The registered pick issues in this cycle
    input  logic                                           issue_pick,
    output logic             [      SLOTS-1:0]             can_issue,
    output logic             [      SLOTS-1:0]             next_onehot,
    // Registered pick. A cycle without one is left to the prefetch FIFO.
    output logic                                           pick_valid_q,
    output logic             [      SLOTS-1:0]             pick_onehot_q,
    output logic             [     SLOT_W-1:0]             pick_slot_q,
    output mnd_sched_level_e                               pick_level_q,
    output logic                                           pick_queued_q,
    output logic                                           pick_injected_q,
    output logic             [NUM_CLASSES-1:0]             pick_class_q,
    output logic             [     PORT_W-1:0]             pick_port_q,
    output logic                                           pick_write_q,
    output logic             [      SET_W-1:0]             pick_set_q
);

  localparam int unsigned REQ_SLOTS = NUM_CLASSES * CLASS_SLOTS;

  // Slot groups
  logic [SLOTS-1:0] in_class  [NUM_CLASSES];
  logic [SLOTS-1:0] in_inject;

  for (genvar i = 0; i < SLOTS; i++) begin : g_group
    assign in_inject[i] = (i >= REQ_SLOTS);
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assign in_class[c][i] = (i >= c * CLASS_SLOTS) && (i < (c + 1) * CLASS_SLOTS);
    end
  end

  localparam int unsigned PICK_CASES = 2;
  localparam int unsigned PICK_STAYS = 0;
  localparam int unsigned PICK_LEAVES = 1;

  logic             [     SLOTS-1:0] case_onehot[PICK_CASES];
  mnd_sched_level_e                  case_level [PICK_CASES];
  logic             [PICK_CASES-1:0] case_valid;
  mnd_sched_level_e                  next_level;
  logic             [    SLOT_W-1:0] next_slot;
  logic                              next_valid;

  // The end of the tag sweep gates the issue alone, not the candidates, so
  // its flag stays off the pick path. A pick made during the sweep waits in
  // the pick register.
  for (genvar i = 0; i < SLOTS; i++) begin : g_can_issue
    logic hold_fits;

    if (i < REQ_SLOTS) begin : g_request
      assign hold_fits = hold_ok[i/CLASS_SLOTS] | ~is_queued[i];
    end else begin : g_injected
      assign hold_fits = 1'b1;
    end

    assign can_issue[i] = space_ok[i] & hold_fits;
  end

  // The next pick is prepared twice, once with the registered pick still
  // waiting and once with it gone, because whether it issues is known only
  // late in the cycle from the arrival. The issue then just selects.
  for (genvar k = 0; k < PICK_CASES; k++) begin : g_pick_case
    logic [     SLOTS-1:0] candidates;
    logic [     SLOTS-1:0] level_vector[LEVEL_INJECT+1];
    logic [LEVEL_INJECT:0] level_any;
    logic [     SLOTS-1:0] eligible;

    if (k == PICK_LEAVES) begin : g_leaves
      assign candidates = can_issue & ~pick_onehot_q;
    end else begin : g_stays
      assign candidates = can_issue;
    end

    assign level_vector[LEVEL_AGED]   = is_aged & candidates;
    assign level_vector[LEVEL_FIXUP]  = is_queued & is_fixup & candidates;
    assign level_vector[LEVEL_REPLAY] = is_replay & candidates;
    assign level_vector[LEVEL_WOKEN]  = is_woken & candidates;
    assign level_vector[LEVEL_CRIT]   = is_queued & in_class[0] & candidates;
    assign level_vector[LEVEL_RT]     = is_queued & in_class[1] & candidates;
    assign level_vector[LEVEL_BULK]   = is_queued & in_class[2] & candidates;
    assign level_vector[LEVEL_INJECT] = is_queued & in_inject & ~is_fixup & candidates;

    for (genvar l = 0; l <= LEVEL_INJECT; l++) begin : g_level_any
      assign level_any[l] = |level_vector[l];
    end

    // Highest level with a candidate, and its candidates
    always_comb begin
      case_level[k] = LEVEL_INJECT;
      eligible      = level_vector[LEVEL_INJECT];
      for (int l = int'(LEVEL_INJECT) - 1; l >= 0; l--) begin
        if (level_any[l]) begin
          case_level[k] = mnd_sched_level_e'(l);
          eligible      = level_vector[l];
        end
      end
    end

    assign case_valid[k] = |level_any;

    // Oldest eligible slot
    for (genvar i = 0; i < SLOTS; i++) begin : g_oldest
      logic [SLOTS-1:0] blocker;

      for (genvar j = 0; j < SLOTS; j++) begin : g_blocker
        assign blocker[j] = eligible[j] & older[j][i];
      end

      assign case_onehot[k][i] = eligible[i] & ~|blocker;
    end
  end

  assign next_onehot = issue_pick ? case_onehot[PICK_LEAVES] : case_onehot[PICK_STAYS];
  assign next_level  = issue_pick ? case_level[PICK_LEAVES] : case_level[PICK_STAYS];
  assign next_valid  = issue_pick ? case_valid[PICK_LEAVES] : case_valid[PICK_STAYS];

  mnd_onehot_to_bin #(
      .N(SLOTS)
  ) u_next_slot (
      .onehot(next_onehot),
      .index (next_slot)
  );

  logic                              next_write;
  logic [    PORT_W-1:0]             next_port;
  logic [     SET_W-1:0]             next_set;
  logic                              next_injected;

  // Both cases are read out, and the late issue choice selects between them
  logic [PICK_CASES-1:0]             case_write;
  logic [PICK_CASES-1:0][PORT_W-1:0] case_port;
  logic [PICK_CASES-1:0][ SET_W-1:0] case_set;

  always_comb begin
    for (int k = 0; k < PICK_CASES; k++) begin
      case_write[k] = 1'b0;
      case_port[k]  = '0;
      case_set[k]   = '0;
      for (int i = 0; i < SLOTS; i++) begin
        case_write[k] = case_write[k] | (case_onehot[k][i] & slot_write[i]);
        case_port[k]  = case_port[k] | ({PORT_W{case_onehot[k][i]}} & slot_port[i]);
        case_set[k]   = case_set[k] | ({SET_W{case_onehot[k][i]}} & slot_set[i]);
      end
    end
  end

  assign next_write = issue_pick ? case_write[PICK_LEAVES] : case_write[PICK_STAYS];
  assign next_port = issue_pick ? case_port[PICK_LEAVES] : case_port[PICK_STAYS];
  assign next_set = issue_pick ? case_set[PICK_LEAVES] : case_set[PICK_STAYS];

  assign next_injected = |next_onehot[REQ_SLOTS+:INJECT_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_onehot_q <= '0;
    end else begin
      pick_valid_q  <= next_valid;
      pick_onehot_q <= next_onehot;
    end
  end

  always_ff @(posedge clk) begin
    pick_slot_q <= next_slot;
    pick_level_q <= next_level;
    pick_queued_q <= (next_level == LEVEL_AGED) | (next_level == LEVEL_FIXUP) |
        (next_level >= LEVEL_CRIT);
    pick_injected_q <= next_injected;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pick_class_q[c] <= |(next_onehot & in_class[c]);
    end
    pick_port_q  <= next_port;
    pick_write_q <= next_write;
    pick_set_q   <= next_set;
  end

endmodule
