// ============================================================================
// mnd_refetch_targets.sv : hit targets kept for a refetch
// ============================================================================

module mnd_refetch_targets
  import mnd_pkg::*;
#(
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic                      clk,
    // Hit leaving S5 for the data array
    input  logic                      hit_valid,
    input  logic        [INDEX_W-1:0] hit_index,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mnd_req_t                  hit_req,
    /* verilator lint_on UNUSEDSIGNAL */
    // Refetch fix-up in S4
    /* verilator lint_off UNUSEDSIGNAL */
    input  mnd_inject_t               fixup,
    /* verilator lint_on UNUSEDSIGNAL */
    output mnd_req_t                  refetch_req
);

  // ==========================================================================
  // Targets
  // ==========================================================================
  logic [PORT_W-1:0] port_q  [ENTRIES];
  logic [ ROB_W-1:0] tag_q   [ENTRIES];
  logic [ BEATS-1:0] beats_q [ENTRIES];
  logic              first_q [ENTRIES];
  logic [S_ID_W-1:0] axi_id_q[ENTRIES];

  always_ff @(posedge clk) begin
    if (hit_valid) begin
      port_q[hit_index]   <= hit_req.port;
      tag_q[hit_index]    <= hit_req.tag;
      beats_q[hit_index]  <= hit_req.beats;
      first_q[hit_index]  <= hit_req.first_beat;
      axi_id_q[hit_index] <= hit_req.axi_id;
    end
  end

  logic [INDEX_W-1:0] fixup_index;

  assign fixup_index = fixup.mshr[INDEX_W-1:0];

  always_comb begin
    refetch_req            = '0;
    refetch_req.line       = fixup.line;
    refetch_req.write      = fixup.dirty;
    refetch_req.beats      = beats_q[fixup_index];
    refetch_req.first_beat = first_q[fixup_index];
    refetch_req.port       = port_q[fixup_index];
    refetch_req.tag        = tag_q[fixup_index];
    refetch_req.axi_id     = axi_id_q[fixup_index];
    refetch_req.stamp.part = fixup.part;
  end

endmodule
