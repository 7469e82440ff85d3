+incdir+dv/model
rtl/pkg/mnd_pkg.sv
dv/bfm/mnd_tb_pkg.sv
dv/model/mnd_ref_model_pkg.sv
dv/unit/model/tb_line_model.sv
