rtl/lme_pkg.sv
-f rtl/lme_common.f
-f rtl/lme_front.f
dv/unit/ingress/tb_lme_ingress.sv
