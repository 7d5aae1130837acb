rtl/lme_pkg.sv
-f rtl/lme_common.f
-f rtl/lme_core.f
dv/unit/walker/tb_lme_walker.sv
