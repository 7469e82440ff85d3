// ============================================================================
// mnd_router_input.sv : router input stage with region decode
// ============================================================================

module mnd_router_input
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8
) (
    input logic           clk,
    input logic           rst_n,
          mnd_cfg_if.unit cfg,
          mnd_req_if.dst  port_req,

    // Registered request and its slice, one-hot
    output logic                        stage_valid,
    output mnd_req_t                    stage_req,
    output mnd_wdata_t                  stage_wdata,
    output logic       [NUM_SLICES-1:0] stage_target,
    input  logic                        stage_take
);

  // ==========================================================================
  // Region decode
  // ==========================================================================
  // The lowest enabled region holding the page decides. Only a pinned region
  // overrides the hash.
  localparam int unsigned SLICE_BITS = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 0;
  localparam int unsigned PAGE_W = ADDR_W - 12;
  localparam int unsigned TARGET_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  logic [     PAGE_W-1:0] page;
  logic [NUM_REGIONS-1:0] region_hit;
  logic [NUM_REGIONS-1:0] region_first;
  logic [   REGION_W-1:0] region_index;
  logic                   region_any;
  logic [    SLICE_W-1:0] hashed_slice;
  logic [    SLICE_W-1:0] pinned_slice;
  logic [    SLICE_W-1:0] slice;
  logic [   TARGET_W-1:0] target_index;
  logic [ NUM_SLICES-1:0] target;

  // Unsigned a >= b as a tree: each bit gives greater and equal, and pairs of
  // spans are joined in log2(PAGE_W) steps. Written as the operator, the
  // compare was built as a chain as long as the page number.
  function automatic logic not_below(input logic [PAGE_W-1:0] a, input logic [PAGE_W-1:0] b);
    logic [PAGE_W-1:0] greater;
    logic [PAGE_W-1:0] equal;
    greater = a & ~b;
    equal   = ~(a ^ b);
    for (int span = 1; span < PAGE_W; span = span * 2) begin
      for (int low = 0; low + span < PAGE_W; low = low + 2 * span) begin
        greater[low] = greater[low+span] | (equal[low+span] & greater[low]);
        equal[low]   = equal[low+span] & equal[low];
      end
    end
    return greater[0] | equal[0];
  endfunction

  assign page = port_req.req.line[LINE_ADDR_W-1-:PAGE_W];

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
    logic from_base;
    logic to_limit;

    assign from_base     = not_below(page, cfg.region[r].base);
    assign to_limit      = not_below(cfg.region[r].limit, page);
    assign region_hit[r] = cfg.region[r].enable & from_base & to_limit;
  end

  mnd_prio_enc #(
      .N(NUM_REGIONS)
  ) u_region_pick (
      .bits  (region_hit),
      .onehot(region_first),
      .index (region_index),
      .valid (region_any)
  );

  assign hashed_slice = slice_hash(port_req.req.line, SLICE_BITS);
  assign pinned_slice = cfg.region[region_index].slice;

  always_comb begin
    if (region_any && cfg.region[region_index].pinned) begin
      slice = pinned_slice;
    end else begin
      slice = hashed_slice;
    end
  end

  // A pinned slice beyond this build's count folds onto the slices present
  if (NUM_SLICES > 1) begin : g_multi
    assign target_index = slice[TARGET_W-1:0];
    assign target       = NUM_SLICES'(1) << target_index;
  end else begin : g_single
    assign target_index = 1'b0;
    assign target       = 1'b1;
  end

  // ==========================================================================
  // Stage register
  // ==========================================================================
  logic capture;

  assign port_req.ready = ~stage_valid | stage_take;
  assign capture        = port_req.valid & port_req.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else if (capture) begin
      stage_valid <= 1'b1;
    end else if (stage_take) begin
      stage_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      stage_req    <= port_req.req;
      stage_wdata  <= port_req.wdata;
      stage_target <= target;
    end
  end

  // ==========================================================================
  // Unused
  // ==========================================================================
  logic unused;
  assign unused = ^{region_first, slice, target_index};

endmodule
