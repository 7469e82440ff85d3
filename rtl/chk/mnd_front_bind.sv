// ============================================================================
// mnd_front_bind.sv : checker binds for the port adapter and router
// ============================================================================

// AXI slave rules and reorder buffer arrivals
bind mnd_port_adapter mnd_chk_port_adapter u_chk_port_adapter (
    .clk           (clk),
    .rst_n         (rst_n),
    .accept        (cfg.accept),
    .s_awid        (s_awid),
    .s_awlen       (s_awlen),
    .s_awvalid     (s_awvalid),
    .s_awready     (s_awready),
    .s_wlast       (s_wlast),
    .s_wvalid      (s_wvalid),
    .s_wready      (s_wready),
    .s_bid         (s_bid),
    .s_bresp       (s_bresp),
    .s_bvalid      (s_bvalid),
    .s_bready      (s_bready),
    .s_arid        (s_arid),
    .s_arlen       (s_arlen),
    .s_arvalid     (s_arvalid),
    .s_arready     (s_arready),
    .s_rid         (s_rid),
    .s_rdata       (s_rdata),
    .s_rresp       (s_rresp),
    .s_rlast       (s_rlast),
    .s_rvalid      (s_rvalid),
    .s_rready      (s_rready),
    .ar_wait       (u_read.ar_valid_q & ~u_read.ar_admit),
    .aw_wait       (u_write.aw_valid_q & ~u_write.aw_admit),
    .req_valid     ({req[2].valid, req[1].valid, req[0].valid}),
    .req_write     ({req[2].req.write, req[1].req.write, req[0].req.write}),
    .req_first_beat({req[2].req.first_beat, req[1].req.first_beat, req[0].req.first_beat}),
    .req_beats     ({req[2].req.beats, req[1].req.beats, req[0].req.beats}),
    .rsp_valid     (rdata.valid),
    .rsp_tag       (rdata.beat.tag),
    .rsp_beat      (rdata.beat.beat),
    .rob_busy      (u_read.u_rob.busy_q),
    .rob_arrived   (u_read.u_rob.arrived_q)
);

// Line requests per class
bind mnd_port_adapter mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_req_t) + $bits(mnd_pkg::mnd_wdata_t))
) u_chk_req_critical (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (req[0].valid),
    .ready  (req[0].ready),
    .payload({req[0].req, req[0].wdata})
);

bind mnd_port_adapter mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_req_t) + $bits(mnd_pkg::mnd_wdata_t))
) u_chk_req_realtime (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (req[1].valid),
    .ready  (req[1].ready),
    .payload({req[1].req, req[1].wdata})
);

bind mnd_port_adapter mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_req_t) + $bits(mnd_pkg::mnd_wdata_t))
) u_chk_req_bulk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (req[2].valid),
    .ready  (req[2].ready),
    .payload({req[2].req, req[2].wdata})
);

// Credits and grants of each slice arbiter
bind mnd_router_xbar mnd_chk_router #(
    .NUM_INPUTS(NUM_INPUTS)
) u_chk_router (
    .clk             (clk),
    .rst_n           (rst_n),
    .credit          ({credit_q[2], credit_q[1], credit_q[0]}),
    .class_grant     (class_grant),
    .credit_return   (slice_req.credit),
    .request         (request),
    .grant           (grant),
    .pf_credit       (pf_credit_q),
    .pf_credit_return(slice_req.pf_credit[NUM_PORTS-1:0]),
    .pf_request      (pf_request),
    .pf_grant        (pf_grant)
);

// Ready registers of the router, each kept as a copy of its skid register's
// empty flag
bind mnd_router_input mnd_chk_copy #(
    .N       (1),
    .INVERTED(1'b1)
) u_chk_ready_copy (
    .clk     (clk),
    .rst_n   (rst_n),
    .original(skid_valid_q),
    .copy    (ready_q)
);

bind mnd_router_rsp mnd_chk_copy #(
    .N       (NUM_SLICES),
    .INVERTED(1'b1)
) u_chk_rdata_ready_copy (
    .clk     (clk),
    .rst_n   (rst_n),
    .original(rdata_skid_valid_q),
    .copy    (rdata_ready_q)
);

// Region drops and prefetch events of the router
bind mnd_slice_router mnd_chk_router_pf #(
    .NUM_PORTS(NUM_PORTS)
) u_chk_router_pf (
    .clk       (clk),
    .rst_n     (rst_n),
    .pf_valid  (pf_valid),
    .pf_refused(pf_refused),
    .pf_sent   (pf_sent),
    .pf_accept (pf_accept),
    .pf_issue  (pf_issue),
    .pf_drop   (pf_drop)
);

// Port-side responses of the router
bind mnd_router_rsp mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_rdata_t))
) u_chk_port_rdata (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (port_rdata.valid),
    .ready  (port_rdata.ready),
    .payload(port_rdata.beat)
);

bind mnd_router_rsp mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_wack_t))
) u_chk_port_wack (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (port_wack.valid),
    .ready  (port_wack.ready),
    .payload(port_wack.ack)
);

// Stream table and prefetch queue
bind mnd_pa_stream mnd_chk_pa_stream #(
    .PORT_INDEX(PORT_INDEX)
) u_chk_pa_stream (
    .clk(clk),
    .rst_n(rst_n),
    .accept(cfg.accept),
    .part_change(cfg.part_change),
    .entry_valid(entry_valid_q),
    .entry_last(entry_last_q),
    .cand_valid(cand_valid_q),
    .cand_part(cand_part_q),
    .slot_valid(slot_valid_q),
    .slot_entry({slot_q[3].entry, slot_q[2].entry, slot_q[1].entry, slot_q[0].entry}),
    .slot_part({
      slot_q[3].stamp.part, slot_q[2].stamp.part, slot_q[1].stamp.part, slot_q[0].stamp.part
    }),
    .slot_gen({slot_q[3].stamp.gen, slot_q[2].stamp.gen, slot_q[1].stamp.gen, slot_q[0].stamp.gen}),
    .push(push),
    .keep(keep),
    .pf_valid(pf_req.valid),
    .pf_ready(pf_req.ready),
    .pf_req(pf_req.req),
    .pf_gen_busy(pf_gen_busy)
);

// Prefetches to the router
bind mnd_pa_stream mnd_chk_valid_ready #(
    .WIDTH($bits(mnd_pkg::mnd_req_t))
) u_chk_pf_req (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (pf_req.valid),
    .ready  (pf_req.ready),
    .payload(pf_req.req)
);
