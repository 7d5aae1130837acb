+incdir+dv/unit/common
rtl/lme_pkg.sv
-f rtl/lme_common.f
-f rtl/lme_match.f
dv/unit/match/tb_lme_match.sv
