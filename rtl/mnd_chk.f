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
rtl/chk/mnd_chk_stash_sweep.sv
rtl/chk/mnd_chk_sweep_slots.sv
rtl/chk/mnd_stash_bind.sv
rtl/chk/mnd_chk_mshr.sv
rtl/chk/mnd_chk_poison.sv
rtl/chk/mnd_chk_mem_port.sv
rtl/chk/mnd_chk_mem_xbar.sv
rtl/chk/mnd_chk_refetch.sv
rtl/chk/mnd_miss_bind.sv
rtl/chk/mnd_chk_port_adapter.sv
rtl/chk/mnd_chk_pa_stream.sv
rtl/chk/mnd_chk_router.sv
rtl/chk/mnd_chk_copy.sv
rtl/chk/mnd_chk_router_pf.sv
rtl/chk/mnd_front_bind.sv
rtl/chk/mnd_chk_walker.sv
rtl/chk/mnd_chk_maint_engine.sv
rtl/chk/mnd_chk_remap.sv
rtl/chk/mnd_maint_bind.sv
rtl/chk/mnd_walker_bind.sv
rtl/chk/mnd_chk_formal_mshr.sv
rtl/chk/mnd_chk_formal_order.sv
rtl/chk/mnd_chk_formal_victim.sv
rtl/chk/mnd_chk_formal_darray.sv
rtl/chk/mnd_formal_bind.sv
