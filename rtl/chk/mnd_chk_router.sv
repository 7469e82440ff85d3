// ============================================================================
// mnd_chk_router.sv : credit and grant rules of one slice arbiter
// ============================================================================

module mnd_chk_router
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_INPUTS = 12,
    localparam int unsigned NUM_PORTS  = NUM_INPUTS / NUM_CLASSES
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [NUM_CLASSES-1:0][CREDIT_W-1:0] credit,
    input logic [NUM_CLASSES-1:0]               class_grant,
    input logic [NUM_CLASSES-1:0]               credit_return,
    input logic [ NUM_INPUTS-1:0]               request,
    input logic [ NUM_INPUTS-1:0]               grant,
    input logic [  NUM_PORTS-1:0]               pf_credit,
    input logic [  NUM_PORTS-1:0]               pf_credit_return,
    input logic [  NUM_PORTS-1:0]               pf_request,
    input logic [  NUM_PORTS-1:0]               pf_grant
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class

    a_credit_bound :
    assert property (@(posedge clk) disable iff (reset) credit[c] <= CREDIT_W'(SLICE_QUEUE_DEPTH))
    else $error("class %0d holds %0d credits", c, credit[c]);

    a_grant_has_credit :
    assert property (@(posedge clk) disable iff (reset) class_grant[c] |-> credit[c] != '0)
    else $error("class %0d granted without a credit", c);

    a_no_extra_return :
    assert property (@(posedge clk) disable iff (reset)
                     credit_return[c] && credit[c] == CREDIT_W'(SLICE_QUEUE_DEPTH) |-> class_grant[c])
    else $error("class %0d credit returned while all credits are held", c);

  end

  a_one_grant :
  assert property (@(posedge clk) disable iff (reset) $onehot0(grant))
  else $error("more than one grant in a cycle: %b", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (reset) (grant & ~request) == '0)
  else $error("grant %b without request %b", grant, request);

  a_one_request :
  assert property (@(posedge clk) disable iff (reset) $onehot0({pf_grant, grant}))
  else
    $error(
        "more than one request for the slice: demand %b, prefetch %b",
        $sampled(
            grant
        ),
        $sampled(
            pf_grant
        )
    );

  // ==========================================================================
  // Prefetch credits and grants
  // ==========================================================================
  // The prefetch credits held by the slice are counted here apart from the
  // arbiter's own bit, so a lost or doubled credit shows in the count.
  logic [NUM_INPUTS-1:0] demand_credited;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_demand
    assign demand_credited[i] = request[i] & (credit[i%NUM_CLASSES] != '0);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pf_port
    logic [1:0] taken_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        taken_q <= '0;
      end else begin
        taken_q <= taken_q + 2'(pf_grant[p]) - 2'(pf_credit_return[p]);
      end
    end

    a_pf_taken_bound :
    assert property (@(posedge clk) disable iff (reset) taken_q <= 2'd1)
    else $error("port %0d holds %0d prefetch entries of the slice", p, $sampled(taken_q));

    a_pf_credit_count :
    assert property (@(posedge clk) disable iff (reset) pf_credit[p] == (taken_q == 2'd0))
    else
      $error(
          "port %0d prefetch credit %0b with %0d taken",
          p,
          $sampled(
              pf_credit[p]
          ),
          $sampled(
              taken_q
          )
      );

    a_pf_grant_credit :
    assert property (@(posedge clk) disable iff (reset) pf_grant[p] |-> pf_credit[p])
    else $error("port %0d prefetch granted without a credit", p);

    a_pf_return_taken :
    assert property (@(posedge clk) disable iff (reset) pf_credit_return[p] |-> taken_q == 2'd1)
    else $error("port %0d prefetch credit returned while none was taken", p);

  end

  a_pf_grant_requested :
  assert property (@(posedge clk) disable iff (reset) (pf_grant & ~pf_request) == '0)
  else $error("prefetch grant %b without request %b", $sampled(pf_grant), $sampled(pf_request));

  a_pf_behind_demand :
  assert property (@(posedge clk) disable iff (reset) pf_grant != '0 |-> demand_credited == '0)
  else $error("prefetch granted while demand inputs %b held credits", $sampled(demand_credited));

  a_class_order :
  assert property (@(posedge clk) disable iff (reset) $onehot0(class_grant))
  else $error("more than one class granted: %b", class_grant);

endmodule
