rtl/pkg/mnd_pkg.sv
rtl/if/mnd_cfg_if.sv
rtl/if/mnd_darray_if.sv
rtl/if/mnd_evt_if.sv
rtl/if/mnd_inject_if.sv
rtl/if/mnd_maint_if.sv
rtl/if/mnd_mem_if.sv
rtl/if/mnd_mshr_if.sv
rtl/if/mnd_miss_wb_if.sv
rtl/if/mnd_rdata_if.sv
rtl/if/mnd_rsp_credit_if.sv
rtl/if/mnd_sched_pipe_if.sv
rtl/if/mnd_walk_if.sv
rtl/if/mnd_ser_if.sv
rtl/if/mnd_slice_req_if.sv
rtl/if/mnd_wack_if.sv
rtl/common/mnd_secded_pkg.sv
rtl/common/mnd_onehot_to_bin.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_popcount.sv
rtl/common/mnd_fifo_count.sv
rtl/common/mnd_fifo.sv
rtl/common/mnd_ram_fifo.sv
rtl/common/mnd_rr_arb.sv
rtl/common/mnd_reset_stage.sv
rtl/common/mnd_age_matrix.sv
rtl/common/mnd_secded_enc.sv
rtl/common/mnd_secded_dec.sv
rtl/common/mnd_secded_row_dec.sv
rtl/ram/mnd_ram_1rw.sv
rtl/ram/mnd_ram_1r1w.sv
-y dv/models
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
rtl/slice/mnd_mshr_buffer.sv
rtl/slice/mnd_mshr_targets.sv
rtl/slice/mnd_mshr_lookup.sv
rtl/slice/mnd_mshr_lineout.sv
rtl/slice/mnd_mshr_fixup.sv
rtl/slice/mnd_mshr_file.sv
rtl/slice/mnd_poison_table.sv
rtl/slice/mnd_write_slots.sv
rtl/slice/mnd_writeback.sv
rtl/slice/mnd_slice_rsp.sv
rtl/slice/mnd_err_merge.sv
rtl/slice/mnd_slice_walker.sv
rtl/slice/mnd_stash_sweep.sv
rtl/slice/mnd_slice.sv
rtl/mem/mnd_mem_xbar.sv
rtl/mem/mnd_mem_port.sv
rtl/chk/mnd_chk_reset_window.sv
rtl/chk/mnd_chk_valid_ready.sv
rtl/chk/mnd_chk_fifo.sv
rtl/chk/mnd_chk_ram_fifo.sv
rtl/chk/mnd_chk_onehot.sv
rtl/chk/mnd_chk_sched.sv
rtl/chk/mnd_chk_sched_prefetch.sv
rtl/chk/mnd_chk_lookup.sv
rtl/chk/mnd_chk_data_array.sv
rtl/chk/mnd_chk_mshr.sv
rtl/chk/mnd_chk_mem_port.sv
rtl/chk/mnd_chk_mem_xbar.sv
rtl/chk/mnd_common_bind.sv
rtl/chk/mnd_ram_fifo_bind.sv
rtl/chk/mnd_slice_core_bind.sv
rtl/chk/mnd_chk_poison.sv
rtl/chk/mnd_chk_stash_sweep.sv
rtl/chk/mnd_chk_sweep_slots.sv
rtl/chk/mnd_stash_bind.sv
rtl/chk/mnd_chk_refetch.sv
rtl/chk/mnd_miss_bind.sv
rtl/chk/mnd_chk_walker.sv
rtl/chk/mnd_walker_bind.sv
dv/unit/mem_port/mnd_miss_tb_pkg.sv
dv/unit/mem_port/mnd_miss_dram.sv
dv/unit/mem_port/mnd_miss_axi_memory.sv
dv/unit/slice/tb_mnd_slice.sv
