+incdir+dv/unit/common
rtl/lme_pkg.sv
-f rtl/lme_common.f
-f rtl/lme_out.f
dv/unit/out/tb_lme_out.sv
