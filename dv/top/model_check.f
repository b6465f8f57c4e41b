+incdir+dv/top
dv/top/tb_top_pkg.sv
dv/top/tb_model_check.sv
