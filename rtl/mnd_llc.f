rtl/pkg/mnd_pkg.sv
rtl/front/mnd_reg_pkg.sv
rtl/if/mnd_cfg_if.sv
rtl/if/mnd_reg_write_if.sv
rtl/if/mnd_darray_if.sv
rtl/if/mnd_evt_if.sv
rtl/if/mnd_inject_if.sv
rtl/if/mnd_maint_if.sv
rtl/if/mnd_mem_if.sv
rtl/if/mnd_mshr_if.sv
rtl/if/mnd_miss_wb_if.sv
rtl/if/mnd_rdata_if.sv
rtl/if/mnd_req_if.sv
rtl/if/mnd_rsp_credit_if.sv
rtl/if/mnd_ser_if.sv
rtl/if/mnd_slice_req_if.sv
rtl/if/mnd_wack_if.sv
rtl/if/mnd_sched_pipe_if.sv
rtl/if/mnd_walk_if.sv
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
rtl/front/mnd_reg_apb.sv
rtl/front/mnd_reg_control.sv
rtl/front/mnd_reg_counters.sv
rtl/front/mnd_regfile.sv
rtl/front/mnd_maint_engine.sv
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
rtl/front/mnd_pa_burst.sv
rtl/front/mnd_pa_step.sv
rtl/front/mnd_pa_lookup.sv
rtl/front/mnd_pa_rob.sv
rtl/front/mnd_pa_read.sv
rtl/front/mnd_pa_stream.sv
rtl/front/mnd_pa_write.sv
rtl/front/mnd_port_adapter.sv
rtl/front/mnd_router_input.sv
rtl/front/mnd_router_xbar.sv
rtl/front/mnd_router_rsp.sv
rtl/front/mnd_slice_router.sv
rtl/top/mnd_llc.sv
