// ============================================================================
// mnd_chk_router.sv : credit and grant rules of one slice arbiter
// ============================================================================

module mnd_chk_router
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 12
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [NUM_CLASSES-1:0][CREDIT_W-1:0] credit,
    input logic [NUM_CLASSES-1:0]               class_grant,
    input logic [NUM_CLASSES-1:0]               credit_return,
    input logic [ NUM_INPUTS-1:0]               request,
    input logic [ NUM_INPUTS-1:0]               grant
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

  a_class_order :
  assert property (@(posedge clk) disable iff (reset) $onehot0(class_grant))
  else $error("more than one class granted: %b", class_grant);

endmodule
