// ============================================================================
// mnd_chk_poison.sv : poison table, poisoned fills and slice error events
// ============================================================================

module mnd_chk_poison
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_MSHRS = DEF_MSHRS
) (
    input logic clk,
    input logic rst_n,

    // Poison table
    input logic                                       add_valid,
    input logic                                       add_entered,
    input logic                                       add_full,
    input logic                                       clear_valid,
    input logic [   LINE_ADDR_W-1:0]                  clear_line,
    input logic                                       full,
    input logic [POISON_ENTRIES-1:0]                  entry_valid,
    input logic [POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] entry_line,
    input logic [   LINE_ADDR_W-1:0]                  s4_line,
    input logic                                       s4_poisoned,

    // Fill reads and their beats
    input logic                        ar_valid,
    input logic                        ar_ready,
    input logic      [LINE_ADDR_W-1:0] ar_line,
    input logic      [     MSHR_W-1:0] ar_id,
    input logic      [  NUM_MSHRS-1:0] ar_waited_poisoned,
    input logic                        r_valid,
    input logic      [     MSHR_W-1:0] r_id,
    input mnd_resp_e                   r_resp,
    input mnd_resp_e                   r_resp_in,

    // Slice error records and their merge
    input mnd_err_evt_t [ERR_SOURCES-1:0] err_in,
    input logic                           err_valid,
    input mnd_err_sum_t                   err_sum
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  // ==========================================================================
  // Table
  // ==========================================================================
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < POISON_ENTRIES; first++) begin
      for (int second = first + 1; second < POISON_ENTRIES; second++) begin
        if (entry_valid[first] && entry_valid[second] &&
            entry_line[first] == entry_line[second]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  a_no_duplicate :
  assert property (@(posedge clk) disable iff (reset) !duplicate)
  else $error("poison table holds a line twice");

  a_full :
  assert property (@(posedge clk) disable iff (reset) full == &entry_valid)
  else $error("poison full flag disagrees with the entries");

  a_offer_outcome :
  assert property (@(posedge clk) disable iff (reset) add_entered || add_full |-> add_valid)
  else $error("poison offer outcome without an offer");

  a_offer_single_outcome :
  assert property (@(posedge clk) disable iff (reset) !(add_entered && add_full))
  else $error("poison offer both entered and dropped");

  a_dropped_only_when_full :
  assert property (@(posedge clk) disable iff (reset) add_full |-> full)
  else $error("poison offer dropped while the table had room");

  logic [POISON_ENTRIES-1:0] clear_match;
  logic [POISON_ENTRIES-1:0] lookup_match;

  for (genvar entry = 0; entry < POISON_ENTRIES; entry++) begin : g_clear
    assign clear_match[entry]  = entry_valid[entry] & (entry_line[entry] == clear_line);
    assign lookup_match[entry] = entry_valid[entry] & (entry_line[entry] == s4_line);
  end

  a_clear_removes :
  assert property (@(posedge clk) disable iff (reset)
      clear_valid && |clear_match |=> !(|(entry_valid & $past(
      clear_match
  ))))
  else $error("cleared poison entry still valid");

  // A whole-line write in S5 clears its line for the operation behind it in
  // S4, which is serialized after the write
  a_clear_forwarded :
  assert property (@(posedge clk) disable iff (reset)
      clear_valid && clear_line == s4_line |-> !s4_poisoned)
  else $error("S4 found line %h poisoned while S5 cleared it", s4_line);

  a_lookup_matches_table :
  assert property (@(posedge clk) disable iff (reset)
      !(clear_valid && clear_line == s4_line) |->
      s4_poisoned == |lookup_match)
  else $error("S4 poison answer for line %h differs from the table", s4_line);

  // ==========================================================================
  // Poisoned fills
  // ==========================================================================
  // A fill read whose line was in the table in the first cycle its address
  // was presented, or that waited for the response of a poisoned write, must
  // see every beat answered SLVERR, and no other fill may see its responses
  // changed. The waited-for flag is the write-back unit's own; the unit test
  // and the order checker cover how it is formed.
  logic [NUM_MSHRS-1:0] issued_poisoned_q;
  logic                 ar_poisoned;
  logic                 ar_waiting_q;
  logic                 ar_new;

  always_ff @(posedge clk) begin
    if (reset) begin
      ar_waiting_q <= 1'b0;
    end else begin
      ar_waiting_q <= ar_valid & ~ar_ready;
    end
  end

  assign ar_new = ar_valid & ~ar_waiting_q;

  always_comb begin
    ar_poisoned = 1'b0;
    for (int entry = 0; entry < POISON_ENTRIES; entry++) begin
      if (entry_valid[entry] && entry_line[entry] == ar_line) begin
        ar_poisoned = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      issued_poisoned_q <= '0;
    end else if (ar_new) begin
      issued_poisoned_q[ar_id[$clog2(NUM_MSHRS)-1:0]] <= ar_poisoned |
          ar_waited_poisoned[ar_id[$clog2(NUM_MSHRS)-1:0]];
    end
  end

  a_poisoned_fill :
  assert property (@(posedge clk) disable iff (reset) r_valid && issued_poisoned_q[r_id[$clog2(
      NUM_MSHRS
  )-1:0]] |-> r_resp == RESP_SLVERR)
  else $error("beat of a poisoned fill for MSHR %0d answered %s", r_id, r_resp.name());

  // A poisoned fill fails without a memory error, so none of its beats is
  // followed by FILL_RESP
  logic fill_resp_event;

  always_comb begin
    fill_resp_event = 1'b0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      fill_resp_event |= err_in[source].valid & (err_in[source].kind == ERR_FILL_RESP);
    end
  end

  a_poisoned_fill_silent :
  assert property (@(posedge clk) disable iff (reset) r_valid && issued_poisoned_q[r_id[$clog2(
      NUM_MSHRS
  )-1:0]] |=> !fill_resp_event)
  else $error("poisoned fill reported as FILL_RESP");

  a_clean_fill_untouched :
  assert property (@(posedge clk) disable iff (reset) r_valid && !issued_poisoned_q[r_id[$clog2(
      NUM_MSHRS
  )-1:0]] |-> r_resp == r_resp_in)
  else $error("beat of an unpoisoned fill for MSHR %0d changed its response", r_id);

  // ==========================================================================
  // Event merge
  // ==========================================================================
  // Every record of a cycle appears in the next cycle's counts and kinds, and
  // the several-flag is up exactly when more than one record arrived.
  int unsigned                 records;
  int unsigned                 corrected_total;
  int unsigned                 uncorrectable_total;
  logic        [ERR_KINDS-1:0] kinds;
  int unsigned                 records_q;
  int unsigned                 corrected_total_q;
  int unsigned                 uncorrectable_total_q;
  logic        [ERR_KINDS-1:0] kinds_q;
  int unsigned                 counted_corrected;
  int unsigned                 counted_uncorrectable;

  always_comb begin
    records             = 0;
    corrected_total     = 0;
    uncorrectable_total = 0;
    kinds               = '0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (err_in[source].valid) begin
        records++;
        kinds[err_in[source].kind] = 1'b1;
        if (err_is_corrected(err_in[source].kind)) corrected_total++;
        if (err_is_uncorrectable(err_in[source].kind)) uncorrectable_total++;
      end
    end
    counted_corrected     = 0;
    counted_uncorrectable = 0;
    for (int part = 0; part < NUM_PARTS; part++) begin
      counted_corrected += 32'(err_sum.corrected[part]);
      counted_uncorrectable += 32'(err_sum.uncorrectable[part]);
    end
  end

  always_ff @(posedge clk) begin
    records_q             <= records;
    corrected_total_q     <= corrected_total;
    uncorrectable_total_q <= uncorrectable_total;
    kinds_q               <= kinds;
  end

  a_every_record_counted :
  assert property (@(posedge clk) disable iff (reset)
      ##1 (counted_corrected == corrected_total_q &&
           counted_uncorrectable == uncorrectable_total_q))
  else
    $error(
        "slice error counts %0d/%0d, records carried %0d/%0d",
        counted_corrected,
        counted_uncorrectable,
        corrected_total_q,
        uncorrectable_total_q
    );

  a_log_record :
  assert property (@(posedge clk) disable iff (reset)
      ##1 (err_sum.several == (records_q > 1) && err_valid == (records_q != 0) &&
           err_sum.kinds == kinds_q))
  else $error("slice log record, kinds or several-flag disagree with %0d records", records_q);

endmodule
