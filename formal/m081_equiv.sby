# ============================================================================
# m081_equiv.sby : mutant m081 proved equal to the scheduler
# ============================================================================

# Both schedulers are flattened, and every register but wake_late_q is turned
# into a shared input (its Q) and a compared output (its D). The miter then
# holds for any common state, and only wake_late_q and the harness's own
# registers are left to reset. The control task drops the slice's decide
# assumption and must find the difference. Names other than ports are hidden
# once exposed, because the long generated names made each run's model files
# about 450 MB.

[tasks]
proof
control

[options]
mode prove
control: expect fail

[engines]
abc pdr

[script]
proof: read_slang --top mnd_fv_sched_ports mnd_pkg.sv mnd_slice_req_if.sv mnd_inject_if.sv mnd_rsp_credit_if.sv mnd_sched_pipe_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_rr_arb.sv mnd_ram_1r1w.sv mnd_fv_regfile_64x64.sv mnd_sched_pick.sv mnd_sched_probe.sv mnd_sched_prefetch.sv mnd_slice_sched.sv mnd_fv_sched_ports.sv
control: read_slang --top mnd_fv_sched_ports -G SLICE_INPUTS=0 mnd_pkg.sv mnd_slice_req_if.sv mnd_inject_if.sv mnd_rsp_credit_if.sv mnd_sched_pipe_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_rr_arb.sv mnd_ram_1r1w.sv mnd_fv_regfile_64x64.sv mnd_sched_pick.sv mnd_sched_probe.sv mnd_sched_prefetch.sv mnd_slice_sched.sv mnd_fv_sched_ports.sv
prep -top mnd_fv_sched_ports
memory_map
opt_clean
dffunmap
flatten
splitnets -driver
autoname
expose -evert-dff t:$dff w:u_sched.wake_late_q w:in_reset_q w:start_q %u %u %ci1:+$dff[Q] t:$dff %i %d
opt_clean
rename -hide w:* c:*
rename mnd_fv_sched_ports gold
design -stash gold
proof: read_slang --top mnd_fv_sched_ports mnd_pkg.sv mnd_slice_req_if.sv mnd_inject_if.sv mnd_rsp_credit_if.sv mnd_sched_pipe_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_rr_arb.sv mnd_ram_1r1w.sv mnd_fv_regfile_64x64.sv mnd_sched_pick.sv mnd_sched_probe.sv mnd_sched_prefetch.sv mutant/mnd_slice_sched.sv mnd_fv_sched_ports.sv
control: read_slang --top mnd_fv_sched_ports -G SLICE_INPUTS=0 mnd_pkg.sv mnd_slice_req_if.sv mnd_inject_if.sv mnd_rsp_credit_if.sv mnd_sched_pipe_if.sv mnd_onehot_to_bin.sv mnd_prio_enc.sv mnd_rr_arb.sv mnd_ram_1r1w.sv mnd_fv_regfile_64x64.sv mnd_sched_pick.sv mnd_sched_probe.sv mnd_sched_prefetch.sv mutant/mnd_slice_sched.sv mnd_fv_sched_ports.sv
prep -top mnd_fv_sched_ports
memory_map
opt_clean
dffunmap
flatten
splitnets -driver
autoname
expose -evert-dff t:$dff w:u_sched.wake_late_q w:in_reset_q w:start_q %u %u %ci1:+$dff[Q] t:$dff %i %d
opt_clean
rename -hide w:* c:*
rename mnd_fv_sched_ports gate
design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
proof: select -assert-count 6 t:$dff
control: select -assert-count 4 t:$dff
prep -top miter

[files]
rtl/pkg/mnd_pkg.sv
rtl/if/mnd_slice_req_if.sv
rtl/if/mnd_inject_if.sv
rtl/if/mnd_rsp_credit_if.sv
rtl/if/mnd_sched_pipe_if.sv
rtl/common/mnd_onehot_to_bin.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_rr_arb.sv
rtl/ram/mnd_ram_1r1w.sv
rtl/slice/mnd_sched_pick.sv
rtl/slice/mnd_sched_probe.sv
rtl/slice/mnd_sched_prefetch.sv
rtl/slice/mnd_slice_sched.sv
formal/mnd_fv_regfile_64x64.sv
formal/mnd_fv_sched_ports.sv
mutant/mnd_slice_sched.sv ${MUTANT_DIR}/mnd_slice_sched.sv
