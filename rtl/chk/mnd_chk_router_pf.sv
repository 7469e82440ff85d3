// ============================================================================
// mnd_chk_router_pf.sv : router region drops and prefetch events
// ============================================================================

module mnd_chk_router_pf
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic        [NUM_PORTS-1:0] pf_valid,
    input logic        [NUM_PORTS-1:0] pf_refused,
    input logic        [NUM_PORTS-1:0] pf_sent,
    input logic        [NUM_PORTS-1:0] pf_accept,
    input mnd_pf_evt_t [NUM_PORTS-1:0] pf_issue,
    input mnd_pf_evt_t [NUM_PORTS-1:0] pf_drop
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port

    a_sent_valid :
    assert property (@(posedge clk) disable iff (reset) pf_sent[p] |-> pf_valid[p])
    else $error("port %0d prefetch sent from an empty stage", p);

    a_dropped_sends_nothing :
    assert property (@(posedge clk) disable iff (reset)
                     pf_valid[p] && pf_refused[p] |-> !pf_sent[p])
    else $error("port %0d prefetch sent into a region that refuses prefetches", p);

    a_region_drop_event :
    assert property (@(posedge clk) disable iff (reset)
                     (pf_drop[p].valid && pf_drop[p].reason == PF_DROP_REGION) == $past(
        pf_valid[p] && pf_refused[p]
    ))
    else $error("port %0d region drop event does not follow the drop", p);

    a_drop_kind :
    assert property (@(posedge clk) disable iff (reset)
                     pf_drop[p].valid |-> pf_drop[p].kind == PF_EVT_DROPPED &&
                     (pf_drop[p].reason == PF_DROP_REGION || pf_drop[p].reason == PF_DROP_TIMEOUT))
    else
      $error(
          "port %0d drop event of kind %0d reason %0d",
          p,
          $sampled(
              pf_drop[p].kind
          ),
          $sampled(
              pf_drop[p].reason
          )
      );

    a_issue_event :
    assert property (@(posedge clk) disable iff (reset) pf_issue[p].valid == $past(pf_accept[p]))
    else $error("port %0d issue event does not follow the handshake", p);

    a_issue_kind :
    assert property (@(posedge clk) disable iff (reset)
                     pf_issue[p].valid |-> pf_issue[p].kind == PF_EVT_ISSUED)
    else $error("port %0d issue event of kind %0d", p, $sampled(pf_issue[p].kind));

  end

  // ==========================================================================
  // Wait limit
  // ==========================================================================
  // The stage and skid of a port are followed as a queue of two, built from
  // the handshakes, the sends and the drop events alone. The drop event
  // shows a cycle late, so the queue is one cycle behind: in each cycle it
  // holds the previous cycle's prefetches and their waits, counted as the
  // cycles since the handshake less one.
  localparam int unsigned WAIT_W = $clog2(PF_FIFO_TIMEOUT) + 1;
  localparam logic [WAIT_W-1:0] LAST_WAIT = WAIT_W'(PF_FIFO_TIMEOUT - 1);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wait
    logic              accept_q;
    logic              sent_q;
    logic              valid_q;
    logic              refused_q;
    logic [       1:0] held_q;
    logic [WAIT_W-1:0] head_wait_q;
    logic [WAIT_W-1:0] tail_wait_q;
    logic              left;
    logic              timed_out;

    assign left      = sent_q | pf_drop[p].valid;
    assign timed_out = pf_drop[p].valid && pf_drop[p].reason == PF_DROP_TIMEOUT;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        accept_q    <= 1'b0;
        sent_q      <= 1'b0;
        valid_q     <= 1'b0;
        refused_q   <= 1'b0;
        held_q      <= '0;
        head_wait_q <= '0;
        tail_wait_q <= '0;
      end else begin
        accept_q  <= pf_accept[p];
        sent_q    <= pf_sent[p];
        valid_q   <= pf_valid[p];
        refused_q <= pf_refused[p];
        held_q    <= held_q - 2'(left && held_q != '0) + 2'(accept_q);

        // Head
        if (held_q == '0 || (left && held_q == 2'd1)) begin
          head_wait_q <= '0;
        end else if (left) begin
          head_wait_q <= tail_wait_q + 1'b1;
        end else begin
          head_wait_q <= head_wait_q + 1'b1;
        end

        // Tail
        if (held_q == 2'd2 && !left) begin
          tail_wait_q <= tail_wait_q + 1'b1;
        end else begin
          tail_wait_q <= '0;
        end
      end
    end

    a_held_matches_stage :
    assert property (@(posedge clk) disable iff (reset) valid_q == (held_q != '0))
    else
      $error(
          "port %0d stage valid %0b while %0d prefetches are held",
          p,
          $sampled(
              valid_q
          ),
          $sampled(
              held_q
          )
      );

    a_held_room :
    assert property (@(posedge clk) disable iff (reset) held_q <= 2'd2)
    else $error("port %0d holds %0d prefetches in stage and skid", p, $sampled(held_q));

    a_one_leaves :
    assert property (@(posedge clk) disable iff (reset) !(sent_q && pf_drop[p].valid))
    else $error("port %0d prefetch sent and dropped in one cycle", p);

    a_leave_held :
    assert property (@(posedge clk) disable iff (reset) left |-> held_q != '0)
    else $error("port %0d prefetch left an empty stage", p);

    // Held at most PF_FIFO_TIMEOUT cycles after its handshake cycle
    a_wait_bound :
    assert property (@(posedge clk) disable iff (reset) held_q != '0 |-> head_wait_q <= LAST_WAIT)
    else $error("port %0d prefetch waited %0d cycles", p, $sampled(head_wait_q) + 1);

    a_skid_below_limit :
    assert property (@(posedge clk) disable iff (reset) held_q == 2'd2 |-> tail_wait_q < LAST_WAIT)
    else $error("port %0d skid prefetch reached the wait limit", p);

    a_timeout_on_time :
    assert property (@(posedge clk) disable iff (reset)
                     held_q != '0 && head_wait_q == LAST_WAIT |-> left)
    else $error("port %0d prefetch kept past its wait limit", p);

    a_timeout_not_early :
    assert property (@(posedge clk) disable iff (reset)
                     timed_out |-> held_q != '0 && head_wait_q == LAST_WAIT && !refused_q)
    else $error("port %0d prefetch timed out after %0d cycles", p, $sampled(head_wait_q) + 1);

    a_timeout_not_sent :
    assert property (@(posedge clk) disable iff (reset)
                     held_q != '0 && head_wait_q == LAST_WAIT && !sent_q && !refused_q |->
                     timed_out)
    else $error("port %0d prefetch at its wait limit left without a time-out event", p);

  end

endmodule
