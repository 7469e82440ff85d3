// ============================================================================
// mnd_chk_sched_prefetch.sv : slice prefetch FIFO rules
// ============================================================================

module mnd_chk_sched_prefetch
  import mnd_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Whole records are passed; the checks read port, line, part and gen
    input mnd_req_t                    arrival_req,
    input mnd_req_t                    issue_req,
    input mnd_req_t                    entry_req    [ENTRIES],
    /* verilator lint_on UNUSEDSIGNAL */
    // Arrival and issue
    input logic                        arrival_valid,
    input logic                        head_issue,
    // Entries held
    input logic        [  ENTRIES-1:0] entry_valid,
    // Credit, time-out and generations
    input logic        [MAX_PORTS-1:0] pf_credit,
    input mnd_pf_evt_t                 pf_timeout,
    input logic        [          1:0] pf_gen_held
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  // ==========================================================================
  // Reference FIFO
  // ==========================================================================
  // Entries in arrival order, each with the cycles since its arrival. An
  // entry that arrived in cycle a is aged 1 in cycle a + 1 and is offered
  // until it is aged PF_FIFO_TIMEOUT.
  int unsigned                                  count;
  logic        [  ENTRIES-1:0][     PORT_W-1:0] ref_port;
  logic        [  ENTRIES-1:0][LINE_ADDR_W-1:0] ref_line;
  logic        [  ENTRIES-1:0][     PART_W-1:0] ref_part;
  logic        [  ENTRIES-1:0]                  ref_gen;
  int unsigned                                  ref_age       [ENTRIES];

  logic                                         head_present;
  logic                                         expect_drop;
  logic                                         leave;
  logic        [MAX_PORTS-1:0]                  expect_credit;
  logic        [          1:0]                  expect_gen;
  logic                                         port_held;

  assign head_present = (count != 0);
  assign expect_drop  = head_present & ~head_issue & (ref_age[0] == PF_FIFO_TIMEOUT);
  assign leave        = head_present & (head_issue | expect_drop);

  always_comb begin
    expect_credit = '0;
    expect_gen    = '0;
    port_held     = 1'b0;
    if (leave) begin
      expect_credit[ref_port[0]] = 1'b1;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      if (i < count) begin
        expect_gen[ref_gen[i]] = 1'b1;
        if (ref_port[i] == arrival_req.port) begin
          port_held = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= 0;
    end else begin
      int unsigned kept;
      kept = count;
      for (int i = 0; i < ENTRIES; i++) begin
        ref_age[i] <= ref_age[i] + 1;
      end
      if (leave) begin
        kept = count - 1;
        for (int i = 0; i + 1 < ENTRIES; i++) begin
          ref_port[i] <= ref_port[i+1];
          ref_line[i] <= ref_line[i+1];
          ref_part[i] <= ref_part[i+1];
          ref_gen[i]  <= ref_gen[i+1];
          ref_age[i]  <= ref_age[i+1] + 1;
        end
      end
      if (arrival_valid && kept < ENTRIES) begin
        ref_port[kept] <= arrival_req.port;
        ref_line[kept] <= arrival_req.line;
        ref_part[kept] <= arrival_req.stamp.part;
        ref_gen[kept]  <= arrival_req.stamp.gen;
        ref_age[kept]  <= 1;
        kept = kept + 1;
      end
      count <= kept;
    end
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  a_no_overflow :
  assert property (@(posedge clk) disable iff (reset) arrival_valid |-> count < ENTRIES)
  else $error("prefetch arrived at a full FIFO");

  a_one_per_port_arrival :
  assert property (@(posedge clk) disable iff (reset) arrival_valid |-> !port_held)
  else $error("second prefetch of port %0d arrived", arrival_req.port);

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry_pair
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_other
      a_one_per_port :
      assert property (@(posedge clk) disable iff (reset)
          entry_valid[i] && entry_valid[j] |-> entry_req[i].port != entry_req[j].port)
      else $error("FIFO entries %0d and %0d both hold port %0d", i, j, entry_req[i].port);
    end
  end

  a_count_matches :
  assert property (@(posedge clk) disable iff (reset) $countones(entry_valid) == count)
  else $error("FIFO holds %0d entries, %0d arrived and not left", $countones(entry_valid), count);

  // ==========================================================================
  // Issue and wait limit
  // ==========================================================================
  a_issue_held :
  assert property (@(posedge clk) disable iff (reset) head_issue |-> head_present)
  else $error("prefetch issued in its arrival cycle or from an empty FIFO");

  a_issue_oldest :
  assert property (@(posedge clk) disable iff (reset)
      head_issue |-> issue_req.line == ref_line[0] && issue_req.port == ref_port[0])
  else $error("issued prefetch is not the oldest");

  a_wait_limit :
  assert property (@(posedge clk) disable iff (reset)
      head_present |-> ref_age[0] <= PF_FIFO_TIMEOUT)
  else $error("prefetch waited %0d cycles", ref_age[0]);

  a_timeout_exact :
  assert property (@(posedge clk) disable iff (reset) pf_timeout.valid == $past(expect_drop))
  else $error("time-out event %0d in the wrong cycle", pf_timeout.valid);

  a_timeout_record :
  assert property (@(posedge clk) disable iff (reset)
      pf_timeout.valid |-> pf_timeout.kind == PF_EVT_DROPPED &&
      pf_timeout.reason == PF_DROP_TIMEOUT && pf_timeout.part == $past(
      ref_part[0]
  ))
  else $error("time-out event record wrong");

  // ==========================================================================
  // Credits and generations
  // ==========================================================================
  a_credit_per_leave :
  assert property (@(posedge clk) disable iff (reset) pf_credit == $past(expect_credit))
  else $error("prefetch credits %b do not match the entries that left", pf_credit);

  a_gen_held :
  assert property (@(posedge clk) disable iff (reset) pf_gen_held == expect_gen)
  else $error("generations held %b, expected %b", pf_gen_held, expect_gen);

endmodule
