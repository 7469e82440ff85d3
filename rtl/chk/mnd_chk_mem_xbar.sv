// ============================================================================
// mnd_chk_mem_xbar.sv : fair return of memory responses to slices
// ============================================================================

module mnd_chk_mem_xbar
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SLICES    = DEF_SLICES,
    parameter int unsigned NUM_MEM_PORTS = DEF_MEM_PORTS,
    parameter string       CHANNEL       = "R"
) (
    input logic clk,
    input logic rst_n,

    // Held beat or response per memory port, its slice, taken this cycle
    input logic [NUM_MEM_PORTS-1:0]              port_valid,
    input logic [NUM_MEM_PORTS-1:0][SLICE_W-1:0] port_slice,
    input logic [NUM_MEM_PORTS-1:0]              port_taken,

    // Slice side
    input logic [NUM_SLICES-1:0] slice_ready
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  localparam int WAIT_BOUND = int'(NUM_MEM_PORTS) - 1;
  localparam int unsigned WAIT_W = $clog2(NUM_MEM_PORTS + 1);

  // ==========================================================================
  // Waiting ports
  // ==========================================================================
  // A port waits while it holds a beat that is not taken. The wait counts
  // only cycles in which its slice takes a beat from some port.
  logic [NUM_MEM_PORTS-1:0]             waiting;
  logic [NUM_MEM_PORTS-1:0]             slice_open;
  logic [NUM_MEM_PORTS-1:0]             other_taken;
  logic [   NUM_SLICES-1:0]             taken_twice;
  logic [NUM_MEM_PORTS-1:0][WAIT_W-1:0] wait_q;

  always_comb begin
    for (int unsigned port = 0; port < NUM_MEM_PORTS; port++) begin
      waiting[port] = port_valid[port] & ~port_taken[port];
      slice_open[port] = 1'b0;
      other_taken[port] = 1'b0;
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        if (port_slice[port] == SLICE_W'(slice)) begin
          slice_open[port] = slice_ready[slice];
        end
      end
      for (int unsigned other = 0; other < NUM_MEM_PORTS; other++) begin
        if (other != port && port_taken[other] && port_slice[other] == port_slice[port]) begin
          other_taken[port] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      int unsigned takers;
      takers = 0;
      for (int unsigned port = 0; port < NUM_MEM_PORTS; port++) begin
        if (port_taken[port] && port_slice[port] == SLICE_W'(slice)) begin
          takers++;
        end
      end
      taken_twice[slice] = (takers > 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_MEM_PORTS; port++) begin
        if (!waiting[port]) begin
          wait_q[port] <= '0;
        end else if (slice_open[port] && wait_q[port] != WAIT_W'(NUM_MEM_PORTS)) begin
          wait_q[port] <= wait_q[port] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  for (genvar port = 0; port < NUM_MEM_PORTS; port++) begin : g_port

    a_taken_held :
    assert property (@(posedge clk) disable iff (reset) port_taken[port] |-> port_valid[port])
    else $error("%s: memory port %0d taken with nothing held", CHANNEL, port);

    a_wait_cause :
    assert property (@(posedge clk) disable iff (reset)
        waiting[port] && slice_open[port] |-> other_taken[port])
    else $error("%s: memory port %0d held back with no other port delivering", CHANNEL, port);

    a_wait_bound :
    assert property (@(posedge clk) disable iff (reset)        waiting[port] && slice_open[port] |-> int'(wait_q[port]) < WAIT_BOUND)
    else
      $error("%s: memory port %0d held back for more than %0d cycles", CHANNEL, port, WAIT_BOUND);

  end

  a_one_per_slice :
  assert property (@(posedge clk) disable iff (reset) taken_twice == '0)
  else $error("%s: a slice took two memory ports in one cycle: %b", CHANNEL, taken_twice);

endmodule
