+incdir+dv/unit/common
rtl/lme_pkg.sv
-f rtl/lme_common.f
-f rtl/lme_alloc.f
dv/unit/pretrade/tb_lme_pretrade.sv
