rtl/pkg/mnd_pkg.sv
rtl/if/mnd_cfg_if.sv
rtl/if/mnd_req_if.sv
rtl/if/mnd_rdata_if.sv
rtl/if/mnd_wack_if.sv
rtl/if/mnd_slice_req_if.sv
rtl/common/mnd_onehot_to_bin.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_fifo_count.sv
rtl/common/mnd_fifo.sv
rtl/common/mnd_rr_arb.sv
rtl/front/mnd_router_input.sv
rtl/front/mnd_router_xbar.sv
rtl/front/mnd_router_rsp.sv
rtl/front/mnd_slice_router.sv
rtl/chk/mnd_chk_reset_window.sv
rtl/chk/mnd_chk_valid_ready.sv
rtl/chk/mnd_chk_fifo.sv
rtl/chk/mnd_chk_onehot.sv
rtl/chk/mnd_common_bind.sv
rtl/chk/mnd_chk_port_adapter.sv
rtl/chk/mnd_chk_router.sv
rtl/chk/mnd_chk_copy.sv
rtl/chk/mnd_chk_router_pf.sv
rtl/chk/mnd_front_bind.sv
dv/unit/router/tb_slice_router.sv
