// ============================================================================
// mnd_poison_table.sv : lines whose dirty data left the array uncorrectable
// ============================================================================

module mnd_poison_table
  import mnd_pkg::*;
#(
    parameter int unsigned ENTRIES = POISON_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // New poisoned line, and the outcome of the offer
    input  logic                   add_valid,
    input  logic [LINE_ADDR_W-1:0] add_line,
    output logic                   add_entered,
    output logic                   add_full,

    // Full-line write serialized this cycle
    input logic                   clear_valid,
    input logic [LINE_ADDR_W-1:0] clear_line,

    // S4 lookup; a clear in the same cycle already counts
    input  logic [LINE_ADDR_W-1:0] lookup_line,
    output logic                   lookup_hit,

    // Fill read check
    input  logic [LINE_ADDR_W-1:0] check_line,
    output logic                   check_hit,

    output logic                                full,
    output logic [ENTRIES-1:0]                  entry_valid,
    output logic [ENTRIES-1:0][LINE_ADDR_W-1:0] entry_line
);

  localparam int unsigned INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  logic [ENTRIES-1:0]                  valid_q;
  logic [ENTRIES-1:0][LINE_ADDR_W-1:0] line_q;

  // ==========================================================================
  // Compares
  // ==========================================================================
  logic [ENTRIES-1:0]                  add_match;
  logic [ENTRIES-1:0]                  clear_match;
  logic [ENTRIES-1:0]                  lookup_match;
  logic [ENTRIES-1:0]                  check_match;
  logic                                lookup_cleared;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_match
    assign add_match[entry]    = valid_q[entry] & (line_q[entry] == add_line);
    assign clear_match[entry]  = valid_q[entry] & (line_q[entry] == clear_line);
    assign lookup_match[entry] = valid_q[entry] & (line_q[entry] == lookup_line);
    assign check_match[entry]  = valid_q[entry] & (line_q[entry] == check_line);
  end

  assign lookup_cleared = clear_valid & (clear_line == lookup_line);
  assign lookup_hit     = |lookup_match & ~lookup_cleared;
  assign check_hit      = |check_match;

  // ==========================================================================
  // Add and clear
  // ==========================================================================
  // A line already listed takes no second entry. A full-line write of the
  // offered line in the same cycle is newer than the offered data, so the
  // offer is dropped.
  logic [ENTRIES-1:0] free_onehot;
  logic [INDEX_W-1:0] free_index;
  logic               free_any;
  logic               add_new;

  mnd_prio_enc #(
      .N(ENTRIES)
  ) u_free (
      .bits  (~valid_q),
      .onehot(free_onehot),
      .index (free_index),
      .valid (free_any)
  );

  assign add_new     = add_valid & ~|add_match & ~(clear_valid & (clear_line == add_line));
  assign add_entered = add_new & free_any;
  assign add_full    = add_new & ~free_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~(clear_valid ? clear_match : '0)) | (add_entered ? free_onehot : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (add_entered) begin
      line_q[free_index] <= add_line;
    end
  end

  assign full        = &valid_q;
  assign entry_valid = valid_q;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    assign entry_line[entry] = valid_q[entry] ? line_q[entry] : '0;
  end

endmodule
