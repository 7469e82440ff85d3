// ============================================================================
// mnd_fv_ready_copy.sv : router ready copies proof harness
// ============================================================================

module mnd_fv_ready_copy
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input mnd_region_t                  region          [NUM_REGIONS],
    input mnd_req_t                     req,
    input mnd_wdata_t                   wdata,
    input logic                         demand_valid,
    input logic                         demand_take,
    input logic                         pf_valid,
    input logic                         pf_take,
    input logic        [NUM_SLICES-1:0] rdata_valid,
    input mnd_rdata_t                   rdata_beat      [ NUM_SLICES],
    input logic        [NUM_SLICES-1:0] wack_valid,
    input mnd_wack_t                    wack_ack        [ NUM_SLICES],
    input logic                         port_rdata_ready,
    input logic                         port_wack_ready
);

  // ==========================================================================
  // Units under proof
  // ==========================================================================
  // The router's demand and prefetch input stages and one response crossbar,
  // as the slice router builds them
  mnd_req_if demand_req ();
  mnd_req_if pf_req ();
  mnd_rdata_if port_rdata ();
  mnd_wack_if port_wack ();

  assign demand_req.valid = demand_valid;
  assign demand_req.req   = req;
  assign demand_req.wdata = wdata;
  assign pf_req.valid     = pf_valid;
  assign pf_req.req       = req;
  assign pf_req.wdata     = wdata;
  assign port_rdata.ready = port_rdata_ready;
  assign port_wack.ready  = port_wack_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  mnd_router_input #(
      .NUM_SLICES(NUM_SLICES)
  ) u_demand_input (
      .clk          (clk),
      .rst_n        (rst_n),
      .region       (region),
      .port_req     (demand_req),
      .stage_valid  (),
      .stage_req    (),
      .stage_wdata  (),
      .stage_target (),
      .stage_take   (demand_take),
      .stage_region (),
      .stage_expired(),
      .held_gen     ()
  );

  mnd_router_input #(
      .NUM_SLICES(NUM_SLICES),
      .WAIT_LIMIT(PF_FIFO_TIMEOUT)
  ) u_pf_input (
      .clk          (clk),
      .rst_n        (rst_n),
      .region       (region),
      .port_req     (pf_req),
      .stage_valid  (),
      .stage_req    (),
      .stage_wdata  (),
      .stage_target (),
      .stage_take   (pf_take),
      .stage_region (),
      .stage_expired(),
      .held_gen     ()
  );

  mnd_router_rsp #(
      .NUM_SLICES(NUM_SLICES)
  ) u_rsp (
      .clk        (clk),
      .rst_n      (rst_n),
      .rdata_valid(rdata_valid),
      .rdata_ready(),
      .rdata_beat (rdata_beat),
      .wack_valid (wack_valid),
      .wack_ready (),
      .wack_ack   (wack_ack),
      .port_rdata (port_rdata),
      .port_wack  (port_wack)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Simulation twins
  // ==========================================================================
  // The bound checkers of rtl/chk/mnd_front_bind.sv, connected as the binds
  // connect them
  mnd_chk_copy #(
      .N       (1),
      .INVERTED(1'b1)
  ) u_chk_demand_copy (
      .clk     (clk),
      .rst_n   (rst_n),
      .original(u_demand_input.skid_valid_q),
      .copy    (u_demand_input.ready_q)
  );

  mnd_chk_copy #(
      .N       (1),
      .INVERTED(1'b1)
  ) u_chk_pf_copy (
      .clk     (clk),
      .rst_n   (rst_n),
      .original(u_pf_input.skid_valid_q),
      .copy    (u_pf_input.ready_q)
  );

  mnd_chk_copy #(
      .N       (NUM_SLICES),
      .INVERTED(1'b1)
  ) u_chk_rdata_copy (
      .clk     (clk),
      .rst_n   (rst_n),
      .original(u_rsp.rdata_skid_valid_q),
      .copy    (u_rsp.rdata_ready_q)
  );

  // ==========================================================================
  // Rules
  // ==========================================================================
  // The first reset may come in any cycle, or in none, and later resets of
  // any length stay free. Each copy holds the complement of its flag in every
  // cycle after the first reset, with no window after it, so a wrong reset
  // value fails at once.
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (reset_seen_q) begin
      assert (u_demand_input.ready_q == !u_demand_input.skid_valid_q);
      assert (u_pf_input.ready_q == !u_pf_input.skid_valid_q);
      assert (u_rsp.rdata_ready_q == ~u_rsp.rdata_skid_valid_q);
    end
  end

endmodule
