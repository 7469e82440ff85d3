// ============================================================================
// mnd_sched_prefetch.sv : slice prefetch FIFO with wait limit
// ============================================================================

module mnd_sched_prefetch
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_PORTS = DEF_PORTS
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Prefetch from the router
    input  logic                        arrival_valid,
    input  mnd_req_t                    arrival_req,
    // Oldest prefetch, offered to S1
    output logic                        head_valid,
    output mnd_req_t                    head_req,
    input  logic                        head_issue,
    // Credit per port, time-out drop and generations held
    output logic        [MAX_PORTS-1:0] pf_credit,
    output mnd_pf_evt_t                 pf_timeout,
    output logic        [          1:0] pf_gen_held
);

  // One entry per port's credit. The entries form a circular buffer, so a
  // leaving head moves two pointers and no payload, and the late issue of
  // the head selects no entry data.
  localparam int unsigned ENTRIES = NUM_PORTS;
  localparam int unsigned POINTER_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned WAIT_W = $clog2(PF_FIFO_TIMEOUT);
  localparam logic [POINTER_W-1:0] LAST_ENTRY = POINTER_W'(ENTRIES - 1);
  // The head is offered in each of its first PF_FIFO_TIMEOUT cycles in the
  // FIFO and dropped at the end of the last one
  localparam logic [WAIT_W-1:0] LAST_WAIT = WAIT_W'(PF_FIFO_TIMEOUT - 1);

  if (NUM_PORTS < 1 || NUM_PORTS > MAX_PORTS || PF_FIFO_TIMEOUT != (1 << WAIT_W))
  begin : g_bad_parameters
    $error("prefetch FIFO parameters out of range");
  end

  function automatic logic [POINTER_W-1:0] next_entry(input logic [POINTER_W-1:0] entry);
    return (entry == LAST_ENTRY) ? '0 : entry + 1'b1;
  endfunction

  // ==========================================================================
  // Entries
  // ==========================================================================
  logic     [  ENTRIES-1:0] valid_q;
  logic     [   WAIT_W-1:0] wait_q       [ENTRIES];
  mnd_req_t                 req_q        [ENTRIES];
  logic     [POINTER_W-1:0] head_q;
  logic     [POINTER_W-1:0] tail_q;

  logic                     push;
  logic                     expired;
  logic                     drop;
  logic                     leave;
  logic     [  ENTRIES-1:0] push_onehot;
  logic     [  ENTRIES-1:0] leave_onehot;

  // Head
  assign head_valid = valid_q[head_q];
  assign head_req   = req_q[head_q];

  // Arrivals are credited, so the tail entry is free; an arrival into a
  // full FIFO is refused and flagged by the checker
  assign push    = arrival_valid & ~valid_q[tail_q];
  assign expired = head_valid & (wait_q[head_q] == LAST_WAIT);
  assign drop    = expired & ~head_issue;
  assign leave   = head_valid & (head_issue | expired);

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    assign push_onehot[i]  = push & (tail_q == POINTER_W'(i));
    assign leave_onehot[i] = leave & (head_q == POINTER_W'(i));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[i] <= 1'b0;
        wait_q[i]  <= '0;
      end else if (push_onehot[i]) begin
        valid_q[i] <= 1'b1;
        wait_q[i]  <= '0;
      end else if (leave_onehot[i]) begin
        valid_q[i] <= 1'b0;
        wait_q[i]  <= '0;
      end else if (valid_q[i]) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (push_onehot[i]) begin
        req_q[i] <= arrival_req;
      end
    end
  end

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (leave) begin
        head_q <= next_entry(head_q);
      end
      if (push) begin
        tail_q <= next_entry(tail_q);
      end
    end
  end

  // ==========================================================================
  // Credit and time-out event
  // ==========================================================================
  logic        [MAX_PORTS-1:0] credit_next;
  logic        [MAX_PORTS-1:0] credit_q;
  mnd_pf_evt_t                 timeout_q;

  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_credit
    assign credit_next[p] = leave & (head_req.port == PORT_W'(p));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q  <= '0;
      timeout_q <= '0;
    end else begin
      credit_q         <= credit_next;
      timeout_q.valid  <= drop;
      timeout_q.kind   <= PF_EVT_DROPPED;
      timeout_q.reason <= PF_DROP_TIMEOUT;
      timeout_q.part   <= head_req.stamp.part;
    end
  end

  assign pf_credit  = credit_q;
  assign pf_timeout = timeout_q;

  // ==========================================================================
  // Generations held
  // ==========================================================================
  logic [ENTRIES-1:0] entry_gen;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry_gen
    assign entry_gen[i] = req_q[i].stamp.gen;
  end

  assign pf_gen_held[0] = |(valid_q & ~entry_gen);
  assign pf_gen_held[1] = |(valid_q & entry_gen);

endmodule
