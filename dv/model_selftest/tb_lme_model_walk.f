+incdir+dv/tb
rtl/lme_pkg.sv
dv/tb/lme_tb_if.sv
dv/tb/lme_ref_pkg.sv
dv/tb/lme_tb_pkg.sv
dv/model_selftest/tb_lme_model_walk.sv
