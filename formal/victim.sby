# ============================================================================
# victim.sby : victim selection rules of the lookup pipeline
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top mnd_fv_victim mnd_pkg.sv mnd_prio_enc.sv mnd_onehot_to_bin.sv mnd_victim_select.sv mnd_lookup_maint.sv mnd_lookup_s4.sv mnd_fv_victim_props.sv mnd_fv_victim.sv
prep -top mnd_fv_victim

[files]
rtl/pkg/mnd_pkg.sv
rtl/common/mnd_prio_enc.sv
rtl/common/mnd_onehot_to_bin.sv
rtl/slice/mnd_victim_select.sv
rtl/slice/mnd_lookup_maint.sv
rtl/slice/mnd_lookup_s4.sv
formal/mnd_fv_victim_props.sv
formal/mnd_fv_victim.sv
