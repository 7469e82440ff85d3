// ============================================================================
// mnd_mshr_lookup.sv : S4 line match and merge answers
// ============================================================================

module mnd_mshr_lookup
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS = DEF_MSHRS,
    localparam int unsigned INDEX_W   = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1,
    localparam int unsigned TARGETS   = 4,
    localparam int unsigned COUNT_W   = 3
) (
    // S4 request
    input logic                   s4_valid,
    input logic [LINE_ADDR_W-1:0] s4_line,
    input logic                   s4_write,

    // Registered entry state
    input logic [  NUM_MSHRS-1:0]              active,
    input logic [  NUM_MSHRS-1:0]              closed,
    input logic [  NUM_MSHRS-1:0]              kind_alloc,
    input logic [  NUM_MSHRS-1:0]              kind_bypass_write,
    input logic [  NUM_MSHRS-1:0]              has_write,
    input logic [  NUM_MSHRS-1:0]              read_after_write,
    input logic [  NUM_MSHRS-1:0][COUNT_W-1:0] target_count,
    input logic [LINE_ADDR_W-1:0]              line             [NUM_MSHRS],

    // S5 command of the same cycle
    input logic                   command_alloc,
    input logic                   command_alloc_read_ok,
    input logic                   command_alloc_write_ok,
    input logic                   command_alloc_bypass,
    input logic                   command_write,
    input logic [LINE_ADDR_W-1:0] command_line,
    input logic [  NUM_MSHRS-1:0] merge_event,
    input logic [  NUM_MSHRS-1:0] retire_event,
    input logic [    INDEX_W-1:0] alloc_entry,

    output logic              match,
    output logic [MSHR_W-1:0] match_id,
    output logic              match_bypass,
    output logic              merge_ok
);

  // ==========================================================================
  // Existing entries
  // ==========================================================================
  // Every term is registered entry state or the S5 command, so the answer
  // already includes what that command does to the entry.
  logic [NUM_MSHRS-1:0] line_match;
  logic [NUM_MSHRS-1:0] read_merge_ok;
  logic [NUM_MSHRS-1:0] write_merge_ok;
  logic [  INDEX_W-1:0] match_index;

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_entry
    logic open;
    logic read_here;

    assign line_match[entry] = active[entry] & ~retire_event[entry] & (line[entry] == s4_line);
    assign open = active[entry] & ~closed[entry];
    assign read_here = merge_event[entry] & ~command_write;

    // A read merged this cycle takes a target slot, and after a merged write
    // it also ends the entry's write merges.
    assign read_merge_ok[entry] = open & ~kind_bypass_write[entry] &
        (read_here ? (target_count[entry] < COUNT_W'(TARGETS - 1)) :
                     (target_count[entry] < COUNT_W'(TARGETS)));
    assign write_merge_ok[entry] = open & kind_alloc[entry] & ~read_after_write[entry] &
        ~(read_here & has_write[entry]);
  end

  mnd_onehot_to_bin #(
      .N(NUM_MSHRS)
  ) u_match_index (
      .onehot(line_match),
      .index (match_index)
  );

  // ==========================================================================
  // Answer, or the entry allocated this cycle
  // ==========================================================================
  logic new_match;

  assign new_match = command_alloc & (command_line == s4_line);

  always_comb begin
    match        = s4_valid & (new_match | (|line_match));
    match_id     = MSHR_W'(match_index);
    match_bypass = |(line_match & ~kind_alloc);
    merge_ok     = s4_write ? |(line_match & write_merge_ok) : |(line_match & read_merge_ok);
    if (new_match) begin
      match_id     = MSHR_W'(alloc_entry);
      match_bypass = command_alloc_bypass;
      merge_ok     = s4_write ? command_alloc_write_ok : command_alloc_read_ok;
    end
  end

endmodule
