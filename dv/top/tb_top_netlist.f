+define+MND_NETLIST
-y dv/models
+libext+.sv
+incdir+dv/top
+incdir+dv/model
rtl/pkg/mnd_pkg.sv
dv/bfm/mnd_tb_pkg.sv
dv/top/mnd_regs_pkg.sv
dv/inject/mnd_inject_pkg.sv
dv/model/mnd_ref_model_pkg.sv
dv/bfm/mnd_axi_master_bfm.sv
dv/bfm/mnd_axi_mem_model.sv
dv/bfm/mnd_apb_master_bfm.sv
dv/top/tb_cover.sv
dv/top/tb_top.sv
