rtl/pkg/mnd_pkg.sv
dv/bfm/mnd_tb_pkg.sv
dv/bfm/mnd_axi_master_bfm.sv
dv/bfm/mnd_axi_mem_model.sv
dv/top/tb_bfm_loopback.sv
