// ============================================================================
// mnd_slice_router.sv : request and response crossbars between ports and slices
// ============================================================================

module mnd_slice_router
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = DEF_PORTS,
    parameter int unsigned NUM_SLICES = DEF_SLICES
) (
    input logic           clk,
    input logic           rst_n,
          mnd_cfg_if.unit cfg,

    // Line requests, index port * 3 + class
    mnd_req_if.dst          port_req [NUM_PORTS*NUM_CLASSES],
    mnd_slice_req_if.router slice_req[           NUM_SLICES],

    // Responses from the slices, index slice * NUM_PORTS + port
    mnd_rdata_if.dst slice_rdata[NUM_SLICES*NUM_PORTS],
    mnd_wack_if.dst  slice_wack [NUM_SLICES*NUM_PORTS],

    // Responses to the port adapters
    mnd_rdata_if.src port_rdata[NUM_PORTS],
    mnd_wack_if.src  port_wack [NUM_PORTS]
);

  localparam int unsigned NUM_INPUTS = NUM_PORTS * NUM_CLASSES;

  // ==========================================================================
  // Region table copy
  // ==========================================================================
  // The input stages compare against a registered copy of the register
  // file's table, so no path runs from the register file into the compares.
  // The copy is exact in use. A remap closes the ports and drains the router
  // before the table changes, and a request admitted when the ports reopen
  // takes more than one cycle to reach the router, so the copy is current.
  mnd_region_t region_q[NUM_REGIONS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        region_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        region_q[r] <= cfg.region[r];
      end
    end
  end

  // ==========================================================================
  // Input stages
  // ==========================================================================
  logic       [NUM_INPUTS-1:0] stage_valid;
  mnd_req_t                    stage_req   [NUM_INPUTS];
  mnd_wdata_t                  stage_wdata [NUM_INPUTS];
  logic       [NUM_SLICES-1:0] stage_target[NUM_INPUTS];
  logic       [NUM_INPUTS-1:0] stage_take;
  logic       [NUM_INPUTS-1:0] slice_grant [NUM_SLICES];

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_input
    logic [NUM_SLICES-1:0] taken_by;

    mnd_router_input #(
        .NUM_SLICES(NUM_SLICES)
    ) u_input (
        .clk         (clk),
        .rst_n       (rst_n),
        .region      (region_q),
        .port_req    (port_req[i]),
        .stage_valid (stage_valid[i]),
        .stage_req   (stage_req[i]),
        .stage_wdata (stage_wdata[i]),
        .stage_target(stage_target[i]),
        .stage_take  (stage_take[i])
    );

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_taken
      assign taken_by[s] = slice_grant[s][i];
    end

    assign stage_take[i] = |taken_by;
  end

  // ==========================================================================
  // Request crossbar, one arbiter per slice
  // ==========================================================================
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic [NUM_INPUTS-1:0] request;

    for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_request
      assign request[i] = stage_valid[i] & stage_target[i][s];
    end

    mnd_router_xbar #(
        .NUM_PORTS(NUM_PORTS)
    ) u_xbar (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .stage_req  (stage_req),
        .stage_wdata(stage_wdata),
        .grant      (slice_grant[s]),
        .slice_req  (slice_req[s])
    );
  end

  // ==========================================================================
  // Response crossbar, one per port
  // ==========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic       [NUM_SLICES-1:0] rdata_valid;
    logic       [NUM_SLICES-1:0] rdata_ready;
    mnd_rdata_t                  rdata_beat  [NUM_SLICES];
    logic       [NUM_SLICES-1:0] wack_valid;
    logic       [NUM_SLICES-1:0] wack_ready;
    mnd_wack_t                   wack_ack    [NUM_SLICES];

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_lane
      assign rdata_valid[s]                   = slice_rdata[s*NUM_PORTS+p].valid;
      assign rdata_beat[s]                    = slice_rdata[s*NUM_PORTS+p].beat;
      assign slice_rdata[s*NUM_PORTS+p].ready = rdata_ready[s];
      assign wack_valid[s]                    = slice_wack[s*NUM_PORTS+p].valid;
      assign wack_ack[s]                      = slice_wack[s*NUM_PORTS+p].ack;
      assign slice_wack[s*NUM_PORTS+p].ready  = wack_ready[s];
    end

    mnd_router_rsp #(
        .NUM_SLICES(NUM_SLICES)
    ) u_rsp (
        .clk        (clk),
        .rst_n      (rst_n),
        .rdata_valid(rdata_valid),
        .rdata_ready(rdata_ready),
        .rdata_beat (rdata_beat),
        .wack_valid (wack_valid),
        .wack_ready (wack_ready),
        .wack_ack   (wack_ack),
        .port_rdata (port_rdata[p]),
        .port_wack  (port_wack[p])
    );
  end

endmodule
