rtl/pkg/mnd_pkg.sv
rtl/front/mnd_reg_pkg.sv
rtl/if/mnd_cfg_if.sv
rtl/if/mnd_reg_write_if.sv
rtl/if/mnd_maint_if.sv
rtl/common/mnd_popcount.sv
rtl/front/mnd_reg_apb.sv
rtl/front/mnd_reg_control.sv
rtl/front/mnd_reg_counters.sv
rtl/front/mnd_regfile.sv
rtl/front/mnd_maint_engine.sv
dv/bfm/mnd_tb_pkg.sv
dv/top/mnd_regs_pkg.sv
dv/unit/regfile/tb_regfile_rules.sv
