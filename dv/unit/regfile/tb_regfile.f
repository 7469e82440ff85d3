rtl/pkg/mnd_pkg.sv
rtl/if/mnd_cfg_if.sv
rtl/front/mnd_regfile.sv
dv/bfm/mnd_tb_pkg.sv
dv/bfm/mnd_apb_master_bfm.sv
dv/unit/regfile/tb_regfile.sv
