# ============================================================================
# ready_copy.sby : router ready registers kept as skid flag copies
# ============================================================================

# The demand and prefetch input stages and the response crossbar at the
# layout build's two slices. The control task reads a copy of the input
# stage, written into the run's folder, whose ready register resets to 0,
# and must fail. The sed script writes the line it changed to fault.log, so
# a pattern that no longer matches stops the run instead.

[tasks]
proof
control

[options]
mode prove
control: expect fail
depth 2

[engines]
smtbmc yices

[script]
control: exec -q -expect-return 0 -- sed -i -f fault.sed fault/mnd_router_input.sv
control: exec -expect-stdout ^1$ -- wc -l < fault.log
proof: read_slang --top mnd_fv_ready_copy mnd_pkg.sv mnd_req_if.sv mnd_rdata_if.sv mnd_wack_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_rr_arb.sv mnd_router_input.sv mnd_router_rsp.sv mnd_chk_reset_window.sv mnd_chk_copy.sv mnd_fv_ready_copy.sv
control: read_slang --top mnd_fv_ready_copy mnd_pkg.sv mnd_req_if.sv mnd_rdata_if.sv mnd_wack_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_rr_arb.sv fault/mnd_router_input.sv mnd_router_rsp.sv mnd_chk_reset_window.sv mnd_chk_copy.sv mnd_fv_ready_copy.sv
prep -top mnd_fv_ready_copy

[file fault.sed]
s/^\( *ready_q *<= \)1'b1;$/\11'b0;/w fault.log

[files]
rtl/pkg/mnd_pkg.sv
rtl/if/mnd_req_if.sv
rtl/if/mnd_rdata_if.sv
rtl/if/mnd_wack_if.sv
rtl/common/mnd_onehot_to_bin.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_rr_arb.sv
rtl/front/mnd_router_input.sv
rtl/front/mnd_router_rsp.sv
rtl/chk/mnd_chk_reset_window.sv
rtl/chk/mnd_chk_copy.sv
formal/mnd_fv_ready_copy.sv
control: fault/mnd_router_input.sv rtl/front/mnd_router_input.sv
