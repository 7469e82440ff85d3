// ============================================================================
// mnd_router_xbar.sv : per-slice request arbitration with credits
// ============================================================================

module mnd_router_xbar
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 4,
    localparam int unsigned NUM_INPUTS = NUM_PORTS * NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,

    // Input stages holding a request for this slice, index port * 3 + class
    input  logic       [NUM_INPUTS-1:0] request,
    input  mnd_req_t                    stage_req  [NUM_INPUTS],
    input  mnd_wdata_t                  stage_wdata[NUM_INPUTS],
    output logic       [NUM_INPUTS-1:0] grant,

    // Prefetch input stages holding a request for this slice, index port
    input  logic     [NUM_PORTS-1:0] pf_request,
    input  mnd_req_t                 pf_stage_req[NUM_PORTS],
    output logic     [NUM_PORTS-1:0] pf_grant,

    // Generation of a prefetch held in the slice register
    output logic [1:0] pf_held_gen,

    mnd_slice_req_if.router slice_req
);

  // ==========================================================================
  // Credits per class
  // ==========================================================================
  localparam logic [CREDIT_W-1:0] FULL_CREDIT = CREDIT_W'(SLICE_QUEUE_DEPTH);

  logic [   CREDIT_W-1:0] credit_q      [NUM_CLASSES];
  logic [NUM_CLASSES-1:0] has_credit;
  logic [NUM_CLASSES-1:0] class_request;
  logic [NUM_CLASSES-1:0] class_grant;
  logic [  NUM_PORTS-1:0] candidate     [NUM_CLASSES];
  logic [  NUM_PORTS-1:0] port_grant    [NUM_CLASSES];

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_credit
    assign has_credit[c] = (credit_q[c] != '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        credit_q[c] <= FULL_CREDIT;
      end else if (class_grant[c] && !slice_req.credit[c]) begin
        credit_q[c] <= credit_q[c] - 1'b1;
      end else if (slice_req.credit[c] && !class_grant[c]) begin
        credit_q[c] <= credit_q[c] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Critical, then real-time, then bulk; round robin among ports
  // ==========================================================================
  logic [                              CLASS_W-1:0] class_index;
  logic                                             class_any;
  logic [$clog2(NUM_PORTS > 1 ? NUM_PORTS : 2)-1:0] pf_index;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic [$clog2(NUM_PORTS > 1 ? NUM_PORTS : 2)-1:0] port_index;
    logic                                             port_any;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign candidate[c][p] = request[p*NUM_CLASSES+c] & has_credit[c];
    end

    assign class_request[c] = |candidate[c];

    mnd_rr_arb #(
        .N(NUM_PORTS)
    ) u_port_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (candidate[c]),
        .advance    (class_grant[c]),
        .grant      (port_grant[c]),
        .grant_index(port_index),
        .any        (port_any)
    );

    logic unused_class;
    assign unused_class = ^{port_index, port_any};
  end

  // ==========================================================================
  // Prefetch credits, one per port
  // ==========================================================================
  // The slice returns a port's credit when the port's prefetch FIFO entry
  // leaves. A credit is only returned while taken, so a grant and a return of
  // one port never meet.
  logic [NUM_PORTS-1:0] pf_credit_q;
  logic [NUM_PORTS-1:0] pf_candidate;
  logic [NUM_PORTS-1:0] pf_port_grant;
  logic                 pf_any;
  logic                 pf_granted;
  logic                 demand_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_credit_q <= '1;
    end else begin
      pf_credit_q <= (pf_credit_q & ~pf_grant) | slice_req.pf_credit[NUM_PORTS-1:0];
    end
  end

  // ==========================================================================
  // Prefetch after every credited demand
  // ==========================================================================
  // The demand check is the OR of the class request vector the class pick
  // reads, so it runs beside the prefetch round robin and only gates its
  // grant at the end.
  assign pf_candidate = pf_request & pf_credit_q;
  assign demand_any   = |class_request;

  mnd_rr_arb #(
      .N(NUM_PORTS)
  ) u_pf_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pf_candidate),
      .advance    (pf_granted),
      .grant      (pf_port_grant),
      .grant_index(pf_index),
      .any        (pf_any)
  );

  assign pf_granted = pf_any & ~demand_any;
  assign pf_grant   = pf_port_grant & {NUM_PORTS{~demand_any}};

  mnd_prio_enc #(
      .N(NUM_CLASSES)
  ) u_class_pick (
      .bits  (class_request),
      .onehot(class_grant),
      .index (class_index),
      .valid (class_any)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_grant_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_grant_class
      assign grant[p*NUM_CLASSES+c] = class_grant[c] & port_grant[c][p];
    end
  end

  // ==========================================================================
  // Slice request register
  // ==========================================================================
  logic       valid_q;
  logic       prefetch_q;
  mnd_req_t   req_q;
  mnd_wdata_t wdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q    <= 1'b0;
      prefetch_q <= 1'b0;
    end else begin
      valid_q    <= class_any | pf_granted;
      prefetch_q <= pf_granted;
    end
  end

  // One-hot select, so no index runs past the inputs present
  mnd_req_t   grant_req;
  mnd_wdata_t grant_wdata;

  always_comb begin
    grant_req   = '0;
    grant_wdata = '0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      grant_req   = grant_req | ({$bits(mnd_req_t) {grant[i]}} & stage_req[i]);
      grant_wdata = grant_wdata | ({$bits(mnd_wdata_t) {grant[i]}} & stage_wdata[i]);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      grant_req = grant_req | ({$bits(mnd_req_t) {pf_grant[p]}} & pf_stage_req[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (class_any || pf_granted) begin
      req_q   <= grant_req;
      wdata_q <= grant_wdata;
    end
  end

  assign slice_req.valid    = valid_q;
  assign slice_req.prefetch = prefetch_q;
  assign slice_req.req      = req_q;
  assign slice_req.wdata    = wdata_q;

  assign pf_held_gen[0]     = valid_q & prefetch_q & ~req_q.stamp.gen;
  assign pf_held_gen[1]     = valid_q & prefetch_q & req_q.stamp.gen;

  // ==========================================================================
  // Unused
  // ==========================================================================
  // Credits of ports beyond this build's count are never returned
  logic unused;
  assign unused = ^{class_index, pf_index, slice_req.pf_credit};

endmodule
