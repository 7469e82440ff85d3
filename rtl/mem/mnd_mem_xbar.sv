// ============================================================================
// mnd_mem_xbar.sv : slices to memory ports by address interleave
// ============================================================================

module mnd_mem_xbar
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SLICES    = DEF_SLICES,
    parameter int unsigned NUM_MEM_PORTS = DEF_MEM_PORTS
) (
    input logic clk,
    input logic rst_n,

    mnd_mem_if.slave slice_mem[NUM_SLICES],
    mnd_mem_if.master port_mem[NUM_MEM_PORTS]
);

  localparam int unsigned MEM_BITS = (NUM_MEM_PORTS > 1) ? $clog2(NUM_MEM_PORTS) : 0;
  localparam int unsigned SLICE_INDEX_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  // Lane depths. A lane of two takes a transfer in every cycle behind its
  // registered ready. The write lane of a slice holds one line, which is
  // half a line per cycle, as much as a memory port's W channel moves.
  localparam int unsigned AR_LANE_DEPTH = 2;
  localparam int unsigned AW_LANE_DEPTH = 1;
  localparam int unsigned R_LANE_DEPTH = 2;
  localparam int unsigned B_LANE_DEPTH = 2;

  typedef struct packed {
    logic [MEM_PORT_W-1:0] channel;
    mnd_mem_ar_t           ar;
  } ar_lane_t;

  typedef struct packed {
    logic [MEM_PORT_W-1:0] channel;
    mnd_mem_aw_t           aw;
  } aw_lane_t;

  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    mnd_mem_r_t         r;
  } r_lane_t;

  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    mnd_mem_b_t         b;
  } b_lane_t;

  // ==========================================================================
  // Slice side lanes
  // ==========================================================================
  // Every slice request enters a lane register with its channel decoded, and
  // the lane's ready is its own register. No slice waits on another slice's
  // request, and the arbiters start from the lane registers.
  logic        [NUM_SLICES-1:0]                 ar_valid;
  mnd_mem_ar_t                                  ar         [NUM_SLICES];
  logic        [NUM_SLICES-1:0][MEM_PORT_W-1:0] ar_channel;
  logic        [NUM_SLICES-1:0]                 ar_ready;
  logic        [NUM_SLICES-1:0]                 aw_valid;
  mnd_mem_aw_t                                  aw         [NUM_SLICES];
  logic        [NUM_SLICES-1:0][MEM_PORT_W-1:0] aw_channel;
  logic        [NUM_SLICES-1:0]                 aw_ready;
  logic        [NUM_SLICES-1:0]                 r_ready;
  logic        [NUM_SLICES-1:0]                 b_ready;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice_side
    ar_lane_t ar_in;
    ar_lane_t ar_head;
    aw_lane_t aw_in;
    aw_lane_t aw_head;

    assign ar_in.channel = mem_channel(slice_mem[slice].ar.line, MEM_BITS);
    assign ar_in.ar      = slice_mem[slice].ar;
    assign aw_in.channel = mem_channel(slice_mem[slice].aw.line, MEM_BITS);
    assign aw_in.aw      = slice_mem[slice].aw;

    /* verilator lint_off PINCONNECTEMPTY */
    // Only the handshakes of the lanes are used.
    mnd_fifo #(
        .WIDTH($bits(ar_lane_t)),
        .DEPTH(AR_LANE_DEPTH)
    ) u_ar_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(slice_mem[slice].ar_valid),
        .push_ready(slice_mem[slice].ar_ready),
        .push_data (ar_in),
        .pop_valid (ar_valid[slice]),
        .pop_ready (ar_ready[slice]),
        .pop_data  (ar_head),
        .count     (),
        .empty     (),
        .full      ()
    );

    mnd_fifo #(
        .WIDTH($bits(aw_lane_t)),
        .DEPTH(AW_LANE_DEPTH)
    ) u_aw_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(slice_mem[slice].aw_valid),
        .push_ready(slice_mem[slice].aw_ready),
        .push_data (aw_in),
        .pop_valid (aw_valid[slice]),
        .pop_ready (aw_ready[slice]),
        .pop_data  (aw_head),
        .count     (),
        .empty     (),
        .full      ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign ar[slice]         = ar_head.ar;
    assign ar_channel[slice] = ar_head.channel;
    assign aw[slice]         = aw_head.aw;
    assign aw_channel[slice] = aw_head.channel;
    assign r_ready[slice]    = slice_mem[slice].r_ready;
    assign b_ready[slice]    = slice_mem[slice].b_ready;
  end

  // ==========================================================================
  // Memory port side lanes
  // ==========================================================================
  // Read data and write responses enter a lane register per memory port, so
  // the ready toward the port is a register and the slice-side arbiters
  // start from flops.
  logic       [NUM_MEM_PORTS-1:0]              r_valid;
  mnd_mem_r_t                                  r            [NUM_MEM_PORTS];
  logic       [NUM_MEM_PORTS-1:0][SLICE_W-1:0] r_slice;
  logic       [NUM_MEM_PORTS-1:0]              b_valid;
  mnd_mem_b_t                                  b            [NUM_MEM_PORTS];
  logic       [NUM_MEM_PORTS-1:0][SLICE_W-1:0] b_slice;
  logic       [NUM_MEM_PORTS-1:0]              port_r_ready;
  logic       [NUM_MEM_PORTS-1:0]              port_b_ready;

  for (genvar port = 0; port < NUM_MEM_PORTS; port++) begin : g_port_side
    r_lane_t r_head;
    b_lane_t b_head;

    /* verilator lint_off PINCONNECTEMPTY */
    mnd_fifo #(
        .WIDTH($bits(r_lane_t)),
        .DEPTH(R_LANE_DEPTH)
    ) u_r_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(port_mem[port].r_valid),
        .push_ready(port_mem[port].r_ready),
        .push_data ({port_mem[port].r_slice, port_mem[port].r}),
        .pop_valid (r_valid[port]),
        .pop_ready (port_r_ready[port]),
        .pop_data  (r_head),
        .count     (),
        .empty     (),
        .full      ()
    );

    mnd_fifo #(
        .WIDTH($bits(b_lane_t)),
        .DEPTH(B_LANE_DEPTH)
    ) u_b_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(port_mem[port].b_valid),
        .push_ready(port_mem[port].b_ready),
        .push_data ({port_mem[port].b_slice, port_mem[port].b}),
        .pop_valid (b_valid[port]),
        .pop_ready (port_b_ready[port]),
        .pop_data  (b_head),
        .count     (),
        .empty     (),
        .full      ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign r[port]       = r_head.r;
    assign r_slice[port] = r_head.slice;
    assign b[port]       = b_head.b;
    assign b_slice[port] = b_head.slice;
  end

  // ==========================================================================
  // Requests: one registered AR and AW per memory port
  // ==========================================================================
  logic [NUM_MEM_PORTS-1:0][NUM_SLICES-1:0] ar_grant_taken;
  logic [NUM_MEM_PORTS-1:0][NUM_SLICES-1:0] aw_grant_taken;

  for (genvar port = 0; port < NUM_MEM_PORTS; port++) begin : g_request
    logic        [   NUM_SLICES-1:0] ar_request;
    logic        [   NUM_SLICES-1:0] ar_grant;
    logic        [SLICE_INDEX_W-1:0] ar_index;
    logic                            ar_any;
    logic                            ar_load;
    logic                            ar_valid_q;
    mnd_mem_ar_t                     ar_q;
    logic        [      SLICE_W-1:0] ar_slice_q;

    logic        [   NUM_SLICES-1:0] aw_request;
    logic        [   NUM_SLICES-1:0] aw_grant;
    logic        [SLICE_INDEX_W-1:0] aw_index;
    logic                            aw_any;
    logic                            aw_load;
    logic                            aw_valid_q;
    mnd_mem_aw_t                     aw_q;
    logic        [      SLICE_W-1:0] aw_slice_q;

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_target
      assign ar_request[slice] = ar_valid[slice] & (ar_channel[slice] == MEM_PORT_W'(port));
      assign aw_request[slice] = aw_valid[slice] & (aw_channel[slice] == MEM_PORT_W'(port));
    end

    // Read addresses
    mnd_rr_arb #(
        .N(NUM_SLICES)
    ) u_ar_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (ar_request),
        .advance    (ar_load),
        .grant      (ar_grant),
        .grant_index(ar_index),
        .any        (ar_any)
    );

    assign ar_load = ar_any & (~ar_valid_q | port_mem[port].ar_ready);
    assign ar_grant_taken[port] = ar_load ? ar_grant : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ar_valid_q <= 1'b0;
      end else if (ar_load) begin
        ar_valid_q <= 1'b1;
      end else if (port_mem[port].ar_ready) begin
        ar_valid_q <= 1'b0;
      end
    end

    mnd_mem_ar_t ar_pick;

    always_comb begin
      ar_pick = '0;
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        ar_pick = ar_pick | (ar_grant[slice] ? ar[slice] : '0);
      end
    end

    always_ff @(posedge clk) begin
      if (ar_load) begin
        ar_q       <= ar_pick;
        ar_slice_q <= SLICE_W'(ar_index);
      end
    end

    assign port_mem[port].ar_valid = ar_valid_q;
    assign port_mem[port].ar       = ar_q;
    assign port_mem[port].ar_slice = ar_slice_q;

    // Write addresses with their lines
    mnd_rr_arb #(
        .N(NUM_SLICES)
    ) u_aw_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (aw_request),
        .advance    (aw_load),
        .grant      (aw_grant),
        .grant_index(aw_index),
        .any        (aw_any)
    );

    assign aw_load = aw_any & (~aw_valid_q | port_mem[port].aw_ready);
    assign aw_grant_taken[port] = aw_load ? aw_grant : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        aw_valid_q <= 1'b0;
      end else if (aw_load) begin
        aw_valid_q <= 1'b1;
      end else if (port_mem[port].aw_ready) begin
        aw_valid_q <= 1'b0;
      end
    end

    mnd_mem_aw_t aw_pick;

    always_comb begin
      aw_pick = '0;
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        aw_pick = aw_pick | (aw_grant[slice] ? aw[slice] : '0);
      end
    end

    always_ff @(posedge clk) begin
      if (aw_load) begin
        aw_q       <= aw_pick;
        aw_slice_q <= SLICE_W'(aw_index);
      end
    end

    assign port_mem[port].aw_valid = aw_valid_q;
    assign port_mem[port].aw       = aw_q;
    assign port_mem[port].aw_slice = aw_slice_q;
  end

  always_comb begin
    ar_ready = '0;
    aw_ready = '0;
    for (int unsigned port = 0; port < NUM_MEM_PORTS; port++) begin
      ar_ready = ar_ready | ar_grant_taken[port];
      aw_ready = aw_ready | aw_grant_taken[port];
    end
  end

  // ==========================================================================
  // Responses: routed back by the slice field of the ID
  // ==========================================================================
  // A slice takes one R beat and one B per cycle, so memory ports returning
  // to the same slice in one cycle take turns.
  logic [NUM_SLICES-1:0][NUM_MEM_PORTS-1:0] r_grant_taken;
  logic [NUM_SLICES-1:0][NUM_MEM_PORTS-1:0] b_grant_taken;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_response
    logic [NUM_MEM_PORTS-1:0] r_request;
    logic [NUM_MEM_PORTS-1:0] r_grant;
    logic                     r_any;
    logic [NUM_MEM_PORTS-1:0] b_request;
    logic [NUM_MEM_PORTS-1:0] b_grant;
    logic                     b_any;

    for (genvar port = 0; port < NUM_MEM_PORTS; port++) begin : g_source
      assign r_request[port] = r_valid[port] & (r_slice[port] == SLICE_W'(slice));
      assign b_request[port] = b_valid[port] & (b_slice[port] == SLICE_W'(slice));
    end

    // The grants drive one-hot muxes, so the indices stay open.
    /* verilator lint_off PINCONNECTEMPTY */
    mnd_rr_arb #(
        .N(NUM_MEM_PORTS)
    ) u_r_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (r_request),
        .advance    (r_ready[slice]),
        .grant      (r_grant),
        .grant_index(),
        .any        (r_any)
    );

    mnd_rr_arb #(
        .N(NUM_MEM_PORTS)
    ) u_b_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (b_request),
        .advance    (b_ready[slice]),
        .grant      (b_grant),
        .grant_index(),
        .any        (b_any)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    mnd_mem_r_t r_pick;
    mnd_mem_b_t b_pick;

    always_comb begin
      r_pick = '0;
      b_pick = '0;
      for (int unsigned port = 0; port < NUM_MEM_PORTS; port++) begin
        r_pick = r_pick | (r_grant[port] ? r[port] : '0);
        b_pick = b_pick | (b_grant[port] ? b[port] : '0);
      end
    end

    assign slice_mem[slice].r_valid = r_any;
    assign slice_mem[slice].r       = r_pick;
    assign slice_mem[slice].r_slice = SLICE_W'(slice);
    assign slice_mem[slice].b_valid = b_any;
    assign slice_mem[slice].b       = b_pick;
    assign slice_mem[slice].b_slice = SLICE_W'(slice);

    assign r_grant_taken[slice]     = r_ready[slice] ? r_grant : '0;
    assign b_grant_taken[slice]     = b_ready[slice] ? b_grant : '0;
  end

  always_comb begin
    port_r_ready = '0;
    port_b_ready = '0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      port_r_ready = port_r_ready | r_grant_taken[slice];
      port_b_ready = port_b_ready | b_grant_taken[slice];
    end
  end

endmodule
