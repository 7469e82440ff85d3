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
    input logic [    NUM_MSHRS-1:0] pf_mark,

    // Entry whose fix-up was loaded this cycle
    output logic [NUM_MSHRS-1:0] inject_event
);

  typedef struct packed {
    logic                     fill_error;
    logic                     has_write;
    logic [LINE_ADDR_W-1:0]   line;
    logic [SET_W-1:0]         set;
    logic [WAY_W-1:0]         way;
    logic [PART_W-1:0]        part;
    logic [MERGE_COUNT_W-1:0] merged_reads;
    logic                     prefetched;
  } entry_fields_t;

  logic          [NUM_MSHRS-1:0] inject_onehot;
  logic          [  INDEX_W-1:0] inject_entry;
  logic                          inject_any;
  logic                          inject_held;
  logic                          inject_load;
  logic                          inject_valid_q;
  entry_fields_t                 inject_fields;
  mnd_inject_t                   inject_op_q;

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

  // The grant selects the entry's fields by AND-OR, which keeps the binary
  // index off the path from the arbiter's register to inject_op_q.
  entry_fields_t entry_fields[NUM_MSHRS];

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_fields
    assign entry_fields[entry].fill_error   = fill_error[entry];
    assign entry_fields[entry].has_write    = has_write[entry];
    assign entry_fields[entry].line         = entry_line[entry];
    assign entry_fields[entry].set          = entry_set[entry];
    assign entry_fields[entry].way          = entry_way[entry];
    assign entry_fields[entry].part         = entry_part[entry];
    assign entry_fields[entry].merged_reads = merged_reads[entry];
    assign entry_fields[entry].prefetched   = pf_mark[entry] & ~merge_event[entry];
  end

  always_comb begin
    inject_fields = '0;
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      inject_fields = inject_fields |
          ({$bits(entry_fields_t) {inject_onehot[entry]}} & entry_fields[entry]);
    end
  end

  always_ff @(posedge clk) begin
    if (inject_load) begin
      inject_op_q <= mnd_inject_t'{
          op: OP_FIXUP,
          fixup: inject_fields.fill_error ? FIXUP_FILL_ERROR : FIXUP_FILL_DONE,
          maint_op: MAINT_CLEAN,
          line: inject_fields.line,
          set: inject_fields.set,
          way: inject_fields.way,
          mshr: MSHR_W'(inject_entry),
          dirty: inject_fields.has_write & ~inject_fields.fill_error,
          part: inject_fields.part,
          sweep_parts: '0,
          merged_reads: inject_fields.merged_reads,
          prefetched: inject_fields.prefetched & ~inject_fields.fill_error
      };
    end
  end

  assign inject.valid = inject_valid_q;
  assign inject.op    = inject_op_q;

  assign inject_event = inject_load ? inject_onehot : '0;

endmodule
