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

    // Prefetches, one channel per port
    mnd_req_if.dst port_pf_req[NUM_PORTS],

    // Prefetch events and generations held, all from registers
    output mnd_pf_evt_t [NUM_PORTS-1:0] pf_issue,
    output mnd_pf_evt_t [NUM_PORTS-1:0] pf_drop,
    output logic        [          1:0] pf_gen_busy,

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
  // PF_DISABLE is not shadowed and acts at once, so its copy is simply
  // loaded every cycle.
  mnd_region_t                   region_q     [NUM_REGIONS];
  logic        [NUM_REGIONS-1:0] pf_disable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        region_q[r] <= '0;
      end
      pf_disable_q <= '0;
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        region_q[r] <= cfg.region[r];
      end
      pf_disable_q <= cfg.pf_disable;
    end
  end

  // ==========================================================================
  // Input stages
  // ==========================================================================
  logic       [NUM_INPUTS-1:0]                  stage_valid;
  mnd_req_t                                     stage_req      [NUM_INPUTS];
  mnd_wdata_t                                   stage_wdata    [NUM_INPUTS];
  logic       [NUM_SLICES-1:0]                  stage_target   [NUM_INPUTS];
  logic       [NUM_INPUTS-1:0]                  stage_take;
  logic       [NUM_INPUTS-1:0]                  slice_grant    [NUM_SLICES];

  // Region and generation outputs of the demand stages are not used
  logic       [NUM_INPUTS-1:0][NUM_REGIONS-1:0] unused_region;
  logic       [NUM_INPUTS-1:0][            1:0] unused_gen;
  logic       [NUM_INPUTS-1:0]                  unused_expired;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_input
    logic [NUM_SLICES-1:0] taken_by;

    mnd_router_input #(
        .NUM_SLICES(NUM_SLICES)
    ) u_input (
        .clk          (clk),
        .rst_n        (rst_n),
        .region       (region_q),
        .port_req     (port_req[i]),
        .stage_valid  (stage_valid[i]),
        .stage_req    (stage_req[i]),
        .stage_wdata  (stage_wdata[i]),
        .stage_target (stage_target[i]),
        .stage_take   (stage_take[i]),
        .stage_region (unused_region[i]),
        .stage_expired(unused_expired[i]),
        .held_gen     (unused_gen[i])
    );

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_taken
      assign taken_by[s] = slice_grant[s][i];
    end

    assign stage_take[i] = |taken_by;
  end

  // ==========================================================================
  // Prefetch input stages
  // ==========================================================================
  // A prefetch whose deciding region refuses prefetches leaves its stage in
  // the crossbar cycle, whatever the credits, and is never offered to a
  // slice. A line in no region has no bit to select and is never refused.
  // A prefetch that reaches its wait limit is still offered in that cycle and
  // leaves unless a slice takes it. The stage and the skid feed one stage
  // register, so at most one prefetch of a port leaves in a cycle and one
  // drop event per port covers both kinds.
  logic     [ NUM_PORTS-1:0] pf_valid;
  mnd_req_t                  pf_req        [ NUM_PORTS];
  logic     [NUM_SLICES-1:0] pf_target     [ NUM_PORTS];
  logic     [ NUM_PORTS-1:0] pf_refused;
  logic     [ NUM_PORTS-1:0] pf_expired;
  logic     [ NUM_PORTS-1:0] pf_timed_out;
  logic     [ NUM_PORTS-1:0] pf_take;
  logic     [ NUM_PORTS-1:0] pf_request;
  logic     [ NUM_PORTS-1:0] slice_pf_grant[NUM_SLICES];
  logic     [           1:0] pf_stage_gen  [ NUM_PORTS];
  logic     [           1:0] pf_slice_gen  [NUM_SLICES];
  logic     [ NUM_PORTS-1:0] pf_accept;
  logic     [ NUM_PORTS-1:0] pf_sent;
  logic     [    PART_W-1:0] pf_accept_part[ NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pf_input
    logic       [ NUM_SLICES-1:0] taken_by;
    logic       [NUM_REGIONS-1:0] region;
    mnd_wdata_t                   unused_wdata;

    mnd_router_input #(
        .NUM_SLICES(NUM_SLICES),
        .WAIT_LIMIT(PF_FIFO_TIMEOUT)
    ) u_input (
        .clk          (clk),
        .rst_n        (rst_n),
        .region       (region_q),
        .port_req     (port_pf_req[p]),
        .stage_valid  (pf_valid[p]),
        .stage_req    (pf_req[p]),
        .stage_wdata  (unused_wdata),
        .stage_target (pf_target[p]),
        .stage_take   (pf_take[p]),
        .stage_region (region),
        .stage_expired(pf_expired[p]),
        .held_gen     (pf_stage_gen[p])
    );

    assign pf_refused[p] = |(region & pf_disable_q);
    assign pf_request[p] = pf_valid[p] & ~pf_refused[p];

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_taken
      assign taken_by[s] = slice_pf_grant[s][p];
    end

    assign pf_sent[p]        = |taken_by;
    assign pf_timed_out[p]   = pf_valid[p] & pf_expired[p] & ~pf_refused[p] & ~pf_sent[p];
    assign pf_take[p]        = pf_sent[p] | (pf_valid[p] & (pf_refused[p] | pf_expired[p]));

    assign pf_accept[p]      = port_pf_req[p].valid & port_pf_req[p].ready;
    assign pf_accept_part[p] = port_pf_req[p].req.stamp.part;

    // A prefetch carries no write data
    logic unused_pf;
    assign unused_pf = ^{unused_wdata};
  end

  // ==========================================================================
  // Request crossbar, one arbiter per slice
  // ==========================================================================
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic [NUM_INPUTS-1:0] request;
    logic [ NUM_PORTS-1:0] pf_slice_request;

    for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_request
      assign request[i] = stage_valid[i] & stage_target[i][s];
    end

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pf_request
      assign pf_slice_request[p] = pf_request[p] & pf_target[p][s];
    end

    mnd_router_xbar #(
        .NUM_PORTS(NUM_PORTS)
    ) u_xbar (
        .clk         (clk),
        .rst_n       (rst_n),
        .request     (request),
        .stage_req   (stage_req),
        .stage_wdata (stage_wdata),
        .grant       (slice_grant[s]),
        .pf_request  (pf_slice_request),
        .pf_stage_req(pf_req),
        .pf_grant    (slice_pf_grant[s]),
        .pf_held_gen (pf_slice_gen[s]),
        .slice_req   (slice_req[s])
    );
  end

  // ==========================================================================
  // Prefetch events and generations held
  // ==========================================================================
  // Each prefetch the stage takes counts as issued. A region drop takes
  // precedence over a time-out in the same cycle. The events and the
  // generation flags leave from registers, as every output to the register
  // file does.
  logic [1:0] pf_gen_held;

  always_comb begin
    pf_gen_held = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      pf_gen_held = pf_gen_held | pf_stage_gen[p];
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      pf_gen_held = pf_gen_held | pf_slice_gen[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_issue    <= '0;
      pf_drop     <= '0;
      pf_gen_busy <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        pf_issue[p].valid  <= pf_accept[p];
        pf_issue[p].kind   <= PF_EVT_ISSUED;
        pf_issue[p].reason <= PF_DROP_NONE;
        pf_issue[p].part   <= pf_accept_part[p];
        pf_drop[p].valid   <= (pf_valid[p] & pf_refused[p]) | pf_timed_out[p];
        pf_drop[p].kind    <= PF_EVT_DROPPED;
        pf_drop[p].reason  <= pf_refused[p] ? PF_DROP_REGION : PF_DROP_TIMEOUT;
        pf_drop[p].part    <= pf_req[p].stamp.part;
      end
      pf_gen_busy <= pf_gen_held;
    end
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

  // ==========================================================================
  // Unused
  // ==========================================================================
  logic unused;
  assign unused = ^{unused_region, unused_gen, unused_expired};

endmodule
