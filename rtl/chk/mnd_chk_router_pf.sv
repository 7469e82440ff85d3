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

    a_drop_event :
    assert property (@(posedge clk) disable iff (reset) pf_drop[p].valid == $past(
        pf_valid[p] && pf_refused[p]
    ))
    else $error("port %0d region drop event does not follow the drop", p);

    a_drop_kind :
    assert property (@(posedge clk) disable iff (reset)
                     pf_drop[p].valid |-> pf_drop[p].kind == PF_EVT_DROPPED &&
                     pf_drop[p].reason == PF_DROP_REGION)
    else
      $error(
          "port %0d region drop event of kind %0d reason %0d",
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

endmodule
