rtl/pkg/mnd_pkg.sv
rtl/common/mnd_secded_pkg.sv
rtl/if/mnd_cfg_if.sv
rtl/if/mnd_darray_if.sv
rtl/if/mnd_inject_if.sv
rtl/if/mnd_mshr_if.sv
rtl/if/mnd_rdata_if.sv
rtl/if/mnd_rsp_credit_if.sv
rtl/if/mnd_ser_if.sv
rtl/if/mnd_slice_req_if.sv
rtl/if/mnd_wack_if.sv
rtl/if/mnd_sched_pipe_if.sv
rtl/if/mnd_walk_if.sv
rtl/common/mnd_onehot_to_bin.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_popcount.sv
rtl/common/mnd_fifo_count.sv
rtl/common/mnd_fifo.sv
rtl/common/mnd_ram_fifo.sv
rtl/common/mnd_rr_arb.sv
rtl/common/mnd_age_matrix.sv
rtl/common/mnd_secded_enc.sv
rtl/common/mnd_secded_dec.sv
rtl/common/mnd_secded_row_dec.sv
rtl/ram/mnd_ram_1rw.sv
rtl/ram/mnd_ram_1r1w.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_64x21.sv
dv/models/fakeram7_64x25.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeram7_64x28.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/mnd_model_sram_1r1w.sv
dv/models/mnd_model_sram_1rw.sv
rtl/slice/mnd_sched_pick.sv
rtl/slice/mnd_sched_probe.sv
rtl/slice/mnd_sched_prefetch.sv
rtl/slice/mnd_slice_sched.sv
rtl/slice/mnd_tag_store.sv
rtl/slice/mnd_inflight_table.sv
rtl/slice/mnd_refetch_targets.sv
rtl/slice/mnd_victim_select.sv
rtl/slice/mnd_lookup_maint.sv
rtl/slice/mnd_lookup_s4.sv
rtl/slice/mnd_lookup_read.sv
rtl/slice/mnd_lookup_pipe.sv
rtl/slice/mnd_data_bank.sv
rtl/slice/mnd_darray_store_rows.sv
rtl/slice/mnd_darray_requests.sv
rtl/slice/mnd_darray_errors.sv
rtl/slice/mnd_data_array.sv
rtl/chk/mnd_chk_reset_window.sv
rtl/chk/mnd_chk_valid_ready.sv
rtl/chk/mnd_chk_fifo.sv
rtl/chk/mnd_chk_ram_fifo.sv
rtl/chk/mnd_chk_onehot.sv
rtl/chk/mnd_common_bind.sv
rtl/chk/mnd_ram_fifo_bind.sv
rtl/chk/mnd_chk_sched.sv
rtl/chk/mnd_chk_sched_prefetch.sv
rtl/chk/mnd_chk_lookup.sv
rtl/chk/mnd_chk_data_array.sv
rtl/chk/mnd_slice_core_bind.sv
