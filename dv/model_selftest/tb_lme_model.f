+incdir+dv/tb
+incdir+dv/model_selftest
rtl/lme_pkg.sv
dv/tb/lme_ref_pkg.sv
dv/model_selftest/tb_lme_model.sv
