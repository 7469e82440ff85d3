// ============================================================================
// mnd_mshr_fixup.sv : fill-done and fill-error fix-up injection
// ============================================================================

module mnd_mshr_fixup
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS = DEF_MSHRS,
    localparam int unsigned INDEX_W   = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1
) (
    input logic clk,
    input logic rst_n,

    mnd_inject_if.src inject,

    // Entries owing a fix-up
    input logic [NUM_MSHRS-1:0] done_candidate,
    input logic [NUM_MSHRS-1:0] error_candidate,
    input logic [NUM_MSHRS-1:0] merge_event,

    // Entry fields
    input logic [    NUM_MSHRS-1:0] fill_error,
    input logic [    NUM_MSHRS-1:0] has_write,
    input logic [  LINE_ADDR_W-1:0] entry_line  [NUM_MSHRS],
    input logic [        SET_W-1:0] entry_set   [NUM_MSHRS],
    input logic [        WAY_W-1:0] entry_way   [NUM_MSHRS],
    input logic [       PART_W-1:0] entry_part  [NUM_MSHRS],
    input logic [MERGE_COUNT_W-1:0] merged_reads[NUM_MSHRS],

    // Entry whose fix-up was loaded this cycle
    output logic [NUM_MSHRS-1:0] inject_event
);

  logic        [NUM_MSHRS-1:0] inject_onehot;
  logic        [  INDEX_W-1:0] inject_entry;
  logic                        inject_any;
  logic                        inject_held;
  logic                        inject_load;
  logic                        inject_valid_q;
  mnd_inject_t                 inject_op_q;

  // Round robin, so that a steady stream of fills in low entries cannot
  // keep a high entry's fix-up waiting
  mnd_rr_arb #(
      .N(NUM_MSHRS)
  ) u_inject_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (done_candidate | error_candidate),
      .advance    (inject_load),
      .grant      (inject_onehot),
      .grant_index(inject_entry),
      .any        (inject_any)
  );

  // A merge in S5 in the cycle after closing still counts: it holds the load
  // back rather than leaving the pick, which keeps the S5 command off the
  // path through the pick.
  assign inject_held = |(inject_onehot & error_candidate & merge_event);
  assign inject_load = inject_any & ~inject_held & (~inject_valid_q | inject.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_valid_q <= 1'b0;
    end else if (inject_load) begin
      inject_valid_q <= 1'b1;
    end else if (inject.ready) begin
      inject_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (inject_load) begin
      inject_op_q <= mnd_inject_t'{
          op: OP_FIXUP,
          fixup: fill_error[inject_entry] ? FIXUP_FILL_ERROR : FIXUP_FILL_DONE,
          maint_op: MAINT_CLEAN,
          line: entry_line[inject_entry],
          set: entry_set[inject_entry],
          way: entry_way[inject_entry],
          mshr: MSHR_W'(inject_entry),
          dirty: has_write[inject_entry] & ~fill_error[inject_entry],
          part: entry_part[inject_entry],
          sweep_parts: '0,
          merged_reads: merged_reads[inject_entry]
      };
    end
  end

  assign inject.valid = inject_valid_q;
  assign inject.op    = inject_op_q;

  assign inject_event = inject_load ? inject_onehot : '0;

endmodule
