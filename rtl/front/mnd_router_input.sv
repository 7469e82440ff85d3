// ============================================================================
// mnd_router_input.sv : router input stage with region decode
// ============================================================================

module mnd_router_input
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    // Cycles a request may wait in the stage and skid, 0 for no limit
    parameter int unsigned WAIT_LIMIT = 0
) (
    input logic          clk,
    input logic          rst_n,
    input mnd_region_t   region  [NUM_REGIONS],
          mnd_req_if.dst port_req,

    // Registered request, and its slice one-hot from the registered compares
    output logic                        stage_valid,
    output mnd_req_t                    stage_req,
    output mnd_wdata_t                  stage_wdata,
    output logic       [NUM_SLICES-1:0] stage_target,
    input  logic                        stage_take,

    // Region that decided the target, one-hot, none for a hashed line
    output logic [NUM_REGIONS-1:0] stage_region,

    // The stage's request reaches its wait limit in this cycle
    output logic stage_expired,

    // Generations of the requests held in the stage and skid registers
    output logic [1:0] held_gen
);

  // ==========================================================================
  // Region decode
  // ==========================================================================
  // The lowest enabled region holding the page decides. Only a pinned region
  // overrides the hash. The page compares and the hash are registered with
  // the request, and the pick among the regions runs from the stage register
  // in the crossbar's cycle, so the path from the port adapter's register
  // holds only the compares. The table is the router's registered copy.
  localparam int unsigned SLICE_BITS = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 0;
  localparam int unsigned PAGE_W = ADDR_W - 12;
  localparam int unsigned TARGET_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  logic [     PAGE_W-1:0]              page;
  logic [NUM_REGIONS-1:0]              region_hit;
  logic [NUM_REGIONS-1:0]              region_first;
  logic [NUM_REGIONS-1:0]              region_pinned;
  logic [NUM_REGIONS-1:0][SLICE_W-1:0] region_slice;
  logic [ NUM_SLICES-1:0]              pinned_target [NUM_REGIONS];
  logic [ NUM_SLICES-1:0]              pinned_pick;
  logic                                pinned;
  logic [    SLICE_W-1:0]              hashed_slice;
  logic [ NUM_SLICES-1:0]              hashed_target;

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

  logic [NUM_REGIONS-1:0] stage_region_hit_q;
  logic [ NUM_SLICES-1:0] stage_hashed_q;

  assign page = port_req.req.line[LINE_ADDR_W-1-:PAGE_W];

  // The pinned slice of each region is decoded from the table registers, so
  // the request's own path only compares the page and selects a one-hot
  // target.
  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
    logic from_base;
    logic to_limit;

    assign from_base        = not_below(page, region[r].base);
    assign to_limit         = not_below(region[r].limit, page);
    assign region_hit[r]    = region[r].enable & from_base & to_limit;
    assign region_pinned[r] = region[r].pinned;
    assign region_slice[r]  = region[r].slice;
  end

  assign hashed_slice = slice_hash(port_req.req.line, SLICE_BITS);

  // A pinned slice beyond this build's count folds onto the slices present
  if (NUM_SLICES > 1) begin : g_multi
    for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_pinned
      assign pinned_target[r] = NUM_SLICES'(1) << region_slice[r][TARGET_W-1:0];
    end

    assign hashed_target = NUM_SLICES'(1) << hashed_slice[TARGET_W-1:0];
  end else begin : g_single
    for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_pinned
      assign pinned_target[r] = 1'b1;
    end

    assign hashed_target = 1'b1;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The one-hot pick steers the AND-OR select, so the index is not used.
  mnd_prio_enc #(
      .N(NUM_REGIONS)
  ) u_region_pick (
      .bits  (stage_region_hit_q),
      .onehot(region_first),
      .index (),
      .valid ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    pinned_pick = '0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      pinned_pick = pinned_pick | ({NUM_SLICES{region_first[r]}} & pinned_target[r]);
    end
  end

  assign pinned       = |(region_first & region_pinned);
  assign stage_target = pinned ? pinned_pick : stage_hashed_q;
  assign stage_region = region_first;

  // ==========================================================================
  // Stage and skid registers
  // ==========================================================================
  // The ready toward the port adapter is the empty flag of the skid
  // register, so it never waits for the crossbar's grant. A request taken
  // while the stage is busy and not granted waits in the skid and moves up
  // when the stage frees. A request into a free stage goes straight in, so
  // the skid adds no cycle. The ready leaves a kept copy of the flag,
  // because the flag itself enables every skid bit and would reach the pin
  // only at the far end of that tree.
  (* keep *)
  logic                         ready_q;
  logic                         skid_valid_q;
  mnd_req_t                     skid_req_q;
  mnd_wdata_t                   skid_wdata_q;
  logic       [NUM_REGIONS-1:0] skid_region_hit_q;
  logic       [ NUM_SLICES-1:0] skid_hashed_q;
  logic                         accept;
  logic                         stage_free;

  assign port_req.ready = ready_q;
  assign accept         = port_req.valid & ~skid_valid_q;
  assign stage_free     = ~stage_valid | stage_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid  <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b1;
    end else begin
      if (stage_free) begin
        stage_valid <= skid_valid_q | accept;
      end
      if (skid_valid_q) begin
        skid_valid_q <= ~stage_free;
        ready_q      <= stage_free;
      end else begin
        skid_valid_q <= accept & ~stage_free;
        ready_q      <= ~(accept & ~stage_free);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_free && skid_valid_q) begin
      stage_req          <= skid_req_q;
      stage_wdata        <= skid_wdata_q;
      stage_region_hit_q <= skid_region_hit_q;
      stage_hashed_q     <= skid_hashed_q;
    end else if (stage_free && accept) begin
      stage_req          <= port_req.req;
      stage_wdata        <= port_req.wdata;
      stage_region_hit_q <= region_hit;
      stage_hashed_q     <= hashed_target;
    end
  end

  always_ff @(posedge clk) begin
    if (!skid_valid_q) begin
      skid_req_q        <= port_req.req;
      skid_wdata_q      <= port_req.wdata;
      skid_region_hit_q <= region_hit;
      skid_hashed_q     <= hashed_target;
    end
  end

  // ==========================================================================
  // Wait limit
  // ==========================================================================
  // A request's wait counts from the cycle after the stage took it, and the
  // skid's count moves up with its request. The counters hold the wait less
  // one, and the limit is compared a cycle ahead into a register, so the
  // crossbar cycle sees only a flop.
  if (WAIT_LIMIT != 0) begin : g_wait
    localparam int unsigned WAIT_W = (WAIT_LIMIT > 2) ? $clog2(WAIT_LIMIT) : 1;
    localparam logic [WAIT_W-1:0] BEFORE_LAST = WAIT_W'(WAIT_LIMIT - 2);

    if (WAIT_LIMIT < 2) begin : g_bad_limit
      $error("router input wait limit below 2 cycles");
    end

    logic [WAIT_W-1:0] stage_wait_q;
    logic [WAIT_W-1:0] skid_wait_q;
    logic              expired_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_wait_q <= '0;
        skid_wait_q  <= '0;
        expired_q    <= 1'b0;
      end else begin
        // Stage
        if (!stage_free) begin
          stage_wait_q <= stage_wait_q + 1'b1;
          expired_q    <= (stage_wait_q == BEFORE_LAST);
        end else if (skid_valid_q) begin
          stage_wait_q <= skid_wait_q + 1'b1;
          expired_q    <= (skid_wait_q == BEFORE_LAST);
        end else begin
          stage_wait_q <= '0;
          expired_q    <= 1'b0;
        end

        // Skid
        if (skid_valid_q && !stage_free) begin
          skid_wait_q <= skid_wait_q + 1'b1;
        end else begin
          skid_wait_q <= '0;
        end
      end
    end

    assign stage_expired = expired_q;
  end else begin : g_no_wait
    assign stage_expired = 1'b0;
  end

  // ==========================================================================
  // Held generations
  // ==========================================================================
  logic stage_gen;
  logic skid_gen;

  assign stage_gen   = stage_req.stamp.gen;
  assign skid_gen    = skid_req_q.stamp.gen;
  assign held_gen[0] = (stage_valid & ~stage_gen) | (skid_valid_q & ~skid_gen);
  assign held_gen[1] = (stage_valid & stage_gen) | (skid_valid_q & skid_gen);

  // ==========================================================================
  // Unused
  // ==========================================================================
  // Slice bits above this build's count are folded away
  logic unused;
  assign unused = ^{region_slice, hashed_slice};

endmodule
