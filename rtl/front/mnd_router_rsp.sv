// ============================================================================
// mnd_router_rsp.sv : response crossbar toward one port
// ============================================================================

module mnd_router_rsp
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8
) (
    input logic clk,
    input logic rst_n,

    // Slice side, one lane per slice
    input  logic       [NUM_SLICES-1:0] rdata_valid,
    output logic       [NUM_SLICES-1:0] rdata_ready,
    input  mnd_rdata_t                  rdata_beat [NUM_SLICES],
    input  logic       [NUM_SLICES-1:0] wack_valid,
    output logic       [NUM_SLICES-1:0] wack_ready,
    input  mnd_wack_t                   wack_ack   [NUM_SLICES],

    // Port side
    mnd_rdata_if.src port_rdata,
    mnd_wack_if.src  port_wack
);

  localparam int unsigned INDEX_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  // ==========================================================================
  // Read data
  // ==========================================================================
  // Beats are arbitrated one at a time. A grant held for a line's second beat
  // can deadlock against another port, because a slice sends fill beats in
  // memory order through one miss data path shared by all its ports.
  //
  // The ready toward each slice is the empty flag of that lane's skid
  // register, so it never depends on another slice's beat. A beat offered
  // while the skid is empty is taken; if the arbiter passes it over, the
  // skid keeps it. A beat that wins goes straight to the output register, so
  // the lanes add no cycle. As in the router's input stages, the ready
  // leaves a kept copy of the flag, because the flag itself enables every
  // skid bit and selects the offered beat.
  (* keep *)
  logic       [NUM_SLICES-1:0] rdata_ready_q;
  logic       [NUM_SLICES-1:0] rdata_skid_valid_q;
  mnd_rdata_t                  rdata_skid_q       [NUM_SLICES];
  logic       [NUM_SLICES-1:0] rdata_offer;
  mnd_rdata_t                  rdata_offer_beat   [NUM_SLICES];
  logic       [NUM_SLICES-1:0] rdata_grant;
  logic       [   INDEX_W-1:0] rdata_index;
  logic                        rdata_any;
  logic                        rdata_free;
  logic                        rdata_take;
  logic       [NUM_SLICES-1:0] rdata_won;
  logic                        rdata_valid_q;
  mnd_rdata_t                  rdata_beat_q;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_rdata_lane
    assign rdata_ready[s]      = rdata_ready_q[s];
    assign rdata_offer[s]      = rdata_skid_valid_q[s] | rdata_valid[s];
    assign rdata_offer_beat[s] = rdata_skid_valid_q[s] ? rdata_skid_q[s] : rdata_beat[s];
    assign rdata_won[s]        = rdata_take & rdata_grant[s];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rdata_skid_valid_q[s] <= 1'b0;
        rdata_ready_q[s]      <= 1'b1;
      end else if (rdata_skid_valid_q[s]) begin
        rdata_skid_valid_q[s] <= ~rdata_won[s];
        rdata_ready_q[s]      <= rdata_won[s];
      end else begin
        rdata_skid_valid_q[s] <= rdata_valid[s] & ~rdata_won[s];
        rdata_ready_q[s]      <= ~(rdata_valid[s] & ~rdata_won[s]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rdata_skid_valid_q[s]) begin
        rdata_skid_q[s] <= rdata_beat[s];
      end
    end
  end

  mnd_rr_arb #(
      .N(NUM_SLICES)
  ) u_rdata_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rdata_offer),
      .advance    (rdata_take),
      .grant      (rdata_grant),
      .grant_index(rdata_index),
      .any        (rdata_any)
  );

  assign rdata_free = ~rdata_valid_q | port_rdata.ready;
  assign rdata_take = rdata_any & rdata_free;

  mnd_rdata_t rdata_pick;

  always_comb begin
    rdata_pick = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      rdata_pick = rdata_pick | ({$bits(mnd_rdata_t) {rdata_grant[s]}} & rdata_offer_beat[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata_valid_q <= 1'b0;
    end else if (rdata_take) begin
      rdata_valid_q <= 1'b1;
    end else if (port_rdata.ready) begin
      rdata_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rdata_take) begin
      rdata_beat_q <= rdata_pick;
    end
  end

  assign port_rdata.valid = rdata_valid_q;
  assign port_rdata.beat  = rdata_beat_q;

  // ==========================================================================
  // Write acknowledgements
  // ==========================================================================
  // Lanes with skid registers as for read data. An acknowledgement has few
  // bits, and its ready is the skid's empty flag itself.
  logic      [NUM_SLICES-1:0] wack_skid_valid_q;
  mnd_wack_t                  wack_skid_q       [NUM_SLICES];
  logic      [NUM_SLICES-1:0] wack_offer;
  mnd_wack_t                  wack_offer_ack    [NUM_SLICES];
  logic      [NUM_SLICES-1:0] wack_grant;
  logic      [   INDEX_W-1:0] wack_index;
  logic                       wack_any;
  logic                       wack_take;
  logic      [NUM_SLICES-1:0] wack_won;
  logic                       wack_valid_q;
  mnd_wack_t                  wack_q;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_wack_lane
    assign wack_ready[s]     = ~wack_skid_valid_q[s];
    assign wack_offer[s]     = wack_skid_valid_q[s] | wack_valid[s];
    assign wack_offer_ack[s] = wack_skid_valid_q[s] ? wack_skid_q[s] : wack_ack[s];
    assign wack_won[s]       = wack_take & wack_grant[s];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wack_skid_valid_q[s] <= 1'b0;
      end else if (wack_skid_valid_q[s]) begin
        wack_skid_valid_q[s] <= ~wack_won[s];
      end else begin
        wack_skid_valid_q[s] <= wack_valid[s] & ~wack_won[s];
      end
    end

    always_ff @(posedge clk) begin
      if (!wack_skid_valid_q[s]) begin
        wack_skid_q[s] <= wack_ack[s];
      end
    end
  end

  mnd_rr_arb #(
      .N(NUM_SLICES)
  ) u_wack_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (wack_offer),
      .advance    (wack_take),
      .grant      (wack_grant),
      .grant_index(wack_index),
      .any        (wack_any)
  );

  assign wack_take = wack_any & (~wack_valid_q | port_wack.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wack_valid_q <= 1'b0;
    end else if (wack_take) begin
      wack_valid_q <= 1'b1;
    end else if (port_wack.ready) begin
      wack_valid_q <= 1'b0;
    end
  end

  mnd_wack_t wack_pick;

  always_comb begin
    wack_pick = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      wack_pick = wack_pick | ({$bits(mnd_wack_t) {wack_grant[s]}} & wack_offer_ack[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (wack_take) begin
      wack_q <= wack_pick;
    end
  end

  assign port_wack.valid = wack_valid_q;
  assign port_wack.ack   = wack_q;

  // ==========================================================================
  // Unused
  // ==========================================================================
  logic unused;
  assign unused = ^{rdata_index, wack_index};

endmodule
