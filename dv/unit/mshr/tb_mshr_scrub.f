rtl/pkg/mnd_pkg.sv
rtl/if/mnd_darray_if.sv
rtl/if/mnd_inject_if.sv
rtl/if/mnd_mem_if.sv
rtl/if/mnd_mshr_if.sv
rtl/if/mnd_miss_wb_if.sv
rtl/if/mnd_rdata_if.sv
rtl/common/mnd_onehot_to_bin.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_fifo_count.sv
rtl/common/mnd_fifo.sv
rtl/common/mnd_rr_arb.sv
rtl/common/mnd_age_matrix.sv
rtl/common/mnd_popcount.sv
rtl/ram/mnd_ram_1r1w.sv
dv/models/mnd_model_sram_1r1w.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_32x46.sv
rtl/common/mnd_secded_pkg.sv
rtl/common/mnd_secded_enc.sv
rtl/common/mnd_secded_dec.sv
rtl/common/mnd_secded_row_dec.sv
rtl/slice/mnd_mshr_buffer.sv
rtl/slice/mnd_mshr_targets.sv
rtl/slice/mnd_mshr_lookup.sv
rtl/slice/mnd_mshr_lineout.sv
rtl/slice/mnd_mshr_fixup.sv
rtl/slice/mnd_mshr_file.sv
rtl/chk/mnd_chk_reset_window.sv
rtl/chk/mnd_chk_valid_ready.sv
rtl/chk/mnd_chk_fifo.sv
rtl/chk/mnd_chk_onehot.sv
rtl/chk/mnd_common_bind.sv
dv/unit/mshr/tb_mshr_scrub.sv
