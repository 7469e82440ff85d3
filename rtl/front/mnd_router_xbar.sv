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
  logic [CLASS_W-1:0] class_index;
  logic               class_any;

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
  mnd_req_t   req_q;
  mnd_wdata_t wdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= class_any;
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
  end

  always_ff @(posedge clk) begin
    if (class_any) begin
      req_q   <= grant_req;
      wdata_q <= grant_wdata;
    end
  end

  assign slice_req.valid = valid_q;
  assign slice_req.req   = req_q;
  assign slice_req.wdata = wdata_q;

  // ==========================================================================
  // Unused
  // ==========================================================================
  logic unused;
  assign unused = ^{class_index};

endmodule
