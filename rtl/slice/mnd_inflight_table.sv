// ============================================================================
// mnd_inflight_table.sv : hits in flight to the data array
// ============================================================================

module mnd_inflight_table
  import mnd_pkg::*;
#(
    parameter  int unsigned ENTRIES    = 8,
    // Entries that maintenance write-backs may hold at once
    parameter  int unsigned HOLD_LIMIT = 2,
    localparam int unsigned INDEX_W    = $clog2(ENTRIES)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // S4 lookup
    input  logic [LINE_ADDR_W-1:0] lookup_line,
    input  logic [      SET_W-1:0] lookup_set,
    output logic                   line_busy,
    output logic [   MAX_WAYS-1:0] busy_ways,
    output logic                   full,
    output logic                   hold_full,
    output logic [    INDEX_W-1:0] free_index,
    // Entry taken by the hit leaving S4
    input  logic                   alloc_valid,
    input  logic [LINE_ADDR_W-1:0] alloc_line,
    input  logic [      SET_W-1:0] alloc_set,
    input  logic [      WAY_W-1:0] alloc_way,
    input  logic                   alloc_hold,
    // MSHR of a held write-back, given in the cycle after the entry is taken
    input  logic                   bind_valid,
    input  logic [    INDEX_W-1:0] bind_index,
    input  logic [     MSHR_W-1:0] bind_mshr,
    // Entry released by the data array
    input  logic                   release_valid,
    input  logic [    INDEX_W-1:0] release_index,
    // Held write-back read out of the data array
    input  logic                   readout_valid,
    input  logic [     MSHR_W-1:0] readout_mshr
);

  logic [ENTRIES-1:0]                  valid_q;
  logic [ENTRIES-1:0]                  hold_q;
  logic [ENTRIES-1:0]                  bound_q;
  logic [ MSHR_W-1:0]                  mshr_q      [ENTRIES];
  logic [ENTRIES-1:0][LINE_ADDR_W-1:0] line_q;
  logic [  SET_W-1:0]                  set_q       [ENTRIES];
  logic [  WAY_W-1:0]                  way_q       [ENTRIES];

  // ==========================================================================
  // Free entry
  // ==========================================================================
  logic [ENTRIES-1:0]                  free_onehot;
  logic                                free_any;

  mnd_prio_enc #(
      .N(ENTRIES)
  ) u_free (
      .bits  (~valid_q),
      .onehot(free_onehot),
      .index (free_index),
      .valid (free_any)
  );

  assign full = ~free_any;

  // Maintenance holds
  localparam int unsigned HOLD_COUNT_W = $clog2(ENTRIES + 1);

  logic [HOLD_COUNT_W-1:0] hold_count;

  mnd_popcount #(
      .N(ENTRIES)
  ) u_hold_count (
      .bits (valid_q & hold_q),
      .count(hold_count)
  );

  assign hold_full = ~free_any | (hold_count >= HOLD_COUNT_W'(HOLD_LIMIT));

  // ==========================================================================
  // Lookup
  // ==========================================================================
  logic [ENTRIES-1:0] line_match;

  always_comb begin
    busy_ways = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      line_match[e] = valid_q[e] & (line_q[e] == lookup_line);
      if (valid_q[e] && set_q[e] == lookup_set) begin
        busy_ways[way_q[e]] = 1'b1;
      end
    end
  end

  assign line_busy = |line_match;

  // ==========================================================================
  // Entries
  // ==========================================================================
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic take;
    logic drop;

    assign take = alloc_valid & free_onehot[e];
    assign drop = hold_q[e] ? (bound_q[e] & readout_valid & (readout_mshr == mshr_q[e])) :
        (release_valid & (release_index == INDEX_W'(e)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[e] <= 1'b0;
        hold_q[e]  <= 1'b0;
        bound_q[e] <= 1'b0;
      end else if (take) begin
        valid_q[e] <= 1'b1;
        hold_q[e]  <= alloc_hold;
        bound_q[e] <= 1'b0;
      end else begin
        if (drop) begin
          valid_q[e] <= 1'b0;
          hold_q[e]  <= 1'b0;
        end
        if (bind_valid && bind_index == INDEX_W'(e)) begin
          bound_q[e] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (bind_valid && bind_index == INDEX_W'(e)) begin
        mshr_q[e] <= bind_mshr;
      end
    end

    always_ff @(posedge clk) begin
      if (take) begin
        line_q[e] <= alloc_line;
        set_q[e]  <= alloc_set;
        way_q[e]  <= alloc_way;
      end
    end
  end

endmodule
