rtl/pkg/mnd_pkg.sv
rtl/if/mnd_cfg_if.sv
rtl/if/mnd_req_if.sv
rtl/common/mnd_onehot_to_bin.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_popcount.sv
rtl/common/mnd_age_matrix.sv
rtl/common/mnd_rr_arb.sv
rtl/common/mnd_fifo_count.sv
rtl/common/mnd_fifo.sv
rtl/front/mnd_pa_stream.sv
rtl/chk/mnd_chk_reset_window.sv
rtl/chk/mnd_chk_valid_ready.sv
rtl/chk/mnd_chk_fifo.sv
rtl/chk/mnd_chk_onehot.sv
rtl/chk/mnd_common_bind.sv
rtl/chk/mnd_chk_port_adapter.sv
rtl/chk/mnd_chk_pa_stream.sv
rtl/chk/mnd_chk_router.sv
rtl/chk/mnd_chk_copy.sv
rtl/chk/mnd_front_bind.sv
dv/unit/prefetch/mnd_pa_stream_model.sv
dv/unit/prefetch/tb_pa_stream.sv
