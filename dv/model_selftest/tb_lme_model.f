+incdir+dv/tb
+incdir+dv/model_selftest
rtl/lme_pkg.sv
+incdir+dv/tb
dv/tb/lme_ref_pkg.sv
dv/model_selftest/tb_lme_model.sv
