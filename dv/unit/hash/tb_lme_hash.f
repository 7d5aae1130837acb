+incdir+dv/unit/common
rtl/lme_pkg.sv
-f rtl/lme_common.f
-f rtl/lme_hash.f
dv/unit/hash/tb_lme_hash.sv
