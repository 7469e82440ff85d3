// ============================================================================
// mnd_sched_probe.sv : slot pool probe, S4 answers and write data
// ============================================================================

module mnd_sched_probe
  import mnd_pkg::*;
#(
    parameter  int unsigned SLOTS        = 44,
    parameter  int unsigned REQ_SLOTS    = 36,
    parameter  int unsigned INJECT_SLOTS = 8,
    localparam int unsigned SLOT_W       = $clog2(SLOTS)
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
          mnd_sched_pipe_if.sched                                     pipe,
    // older[j][i]: slot j arrived before slot i
    input logic                   [       SLOTS-1:0]                  older           [SLOTS],
    input logic                   [   REQ_SLOTS-1:0][LINE_ADDR_W-1:0] slot_line,
    // Markers and MSHR waiters held in the slot states
    input logic                   [   REQ_SLOTS-1:0]                  replay_marked,
    input logic                   [   REQ_SLOTS-1:0]                  park_marked,
    input logic                   [   REQ_SLOTS-1:0]                  mshr_wait,
    input logic                   [INJECT_SLOTS-1:0]                  inject_parked,
    input logic                   [INJECT_SLOTS-1:0]                  inject_mshr_wait,
    // Slot of the decision in S5, not yet applied
    input logic                   [       SLOTS-1:0]                  decide_onehot,
    // Write data of an arriving request
    input logic                                                       wdata_write,
    input logic                   [      SLOT_W-1:0]                  wdata_slot,
    input mnd_wdata_t                                                 wdata
);

  localparam int unsigned WDATA_ADDR_W = $clog2(REQ_SLOTS);

  // The S3 op's line is compared with every request slot, and the pairs that
  // are older than it are kept. In S4 the answers combine these with the slot
  // states of that cycle. The decision of the op ahead is still in S5 and not
  // yet applied, so its slot answers from that decision instead. A prefetch
  // holds no slot and has no age, so every slot counts as ahead of it.
  logic [REQ_SLOTS-1:0] probe_older;
  logic [REQ_SLOTS-1:0] probe_same_line;
  logic [REQ_SLOTS-1:0] older_q;
  logic [REQ_SLOTS-1:0] older_same_line_q;
  logic                 probe_valid_q;
  logic                 probe_write_q;
  logic [   SLOT_W-1:0] probe_slot_q;

  for (genvar j = 0; j < REQ_SLOTS; j++) begin : g_probe
    logic [SLOTS-1:0] column_select;

    for (genvar i = 0; i < SLOTS; i++) begin : g_column
      assign column_select[i] = older[j][i] & (pipe.probe_slot == SLOT_W'(i));
    end

    assign probe_older[j]     = pipe.probe_prefetch | (|column_select);
    assign probe_same_line[j] = (slot_line[j] == pipe.probe_line);
  end

  // Injected slots older than the probed op, for the MSHR waiters
  logic [INJECT_SLOTS-1:0] probe_older_inject;
  logic [INJECT_SLOTS-1:0] older_inject_q;
  logic                    inject_waiter;

  for (genvar j = 0; j < INJECT_SLOTS; j++) begin : g_probe_inject
    logic [SLOTS-1:0] column_select;

    for (genvar i = 0; i < SLOTS; i++) begin : g_column
      assign column_select[i] = older[REQ_SLOTS+j][i] & (pipe.probe_slot == SLOT_W'(i));
    end

    assign probe_older_inject[j] = pipe.probe_prefetch | (|column_select);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_valid_q     <= 1'b0;
      older_q           <= '0;
      older_same_line_q <= '0;
      older_inject_q    <= '0;
    end else begin
      probe_valid_q     <= pipe.probe_valid;
      older_q           <= {REQ_SLOTS{pipe.probe_valid}} & probe_older;
      older_same_line_q <= {REQ_SLOTS{pipe.probe_valid}} & probe_older & probe_same_line;
      older_inject_q    <= {INJECT_SLOTS{pipe.probe_valid}} & probe_older_inject;
    end
  end

  always_ff @(posedge clk) begin
    probe_write_q <= pipe.probe_write;
    probe_slot_q  <= pipe.probe_slot;
  end

  logic [   REQ_SLOTS-1:0] ahead_replay;
  logic [   REQ_SLOTS-1:0] ahead_park;
  logic [   REQ_SLOTS-1:0] ahead_waiter;
  logic [INJECT_SLOTS-1:0] ahead_inject_waiter;

  for (genvar i = 0; i < REQ_SLOTS; i++) begin : g_ahead
    assign ahead_replay[i] = decide_onehot[i] ? pipe.decide_replay : replay_marked[i];
    assign ahead_park[i] = decide_onehot[i] ? pipe.decide_park : park_marked[i];
    assign ahead_waiter[i] = decide_onehot[i] ? (pipe.decide_park & pipe.decide_park_mshr) :
        (park_marked[i] & mshr_wait[i]);
  end

  for (genvar i = 0; i < INJECT_SLOTS; i++) begin : g_ahead_inject
    assign ahead_inject_waiter[i] = decide_onehot[REQ_SLOTS+i] ?
        (pipe.decide_park & pipe.decide_park_mshr) : (inject_parked[i] & inject_mshr_wait[i]);
  end

  assign pipe.replay_marker = |(older_same_line_q & ahead_replay);
  assign pipe.park_marker   = |(older_same_line_q & ahead_park);
  assign inject_waiter      = |(older_inject_q & ahead_inject_waiter);
  assign pipe.mshr_waiter   = |(older_q & ahead_waiter) | inject_waiter;

  // ==========================================================================
  // Write data
  // ==========================================================================
  // Stored at arrival, read while the request is in S4 and handed to S5.
  mnd_ram_1r1w #(
      .DEPTH(REQ_SLOTS),
      .WIDTH($bits(mnd_wdata_t))
  ) u_wdata (
      .clk  (clk),
      .ren  (probe_valid_q & probe_write_q),
      .raddr(probe_slot_q[WDATA_ADDR_W-1:0]),
      .rdata(pipe.wdata),
      .wen  (wdata_write),
      .waddr(wdata_slot[WDATA_ADDR_W-1:0]),
      .wdata(wdata)
  );

endmodule
