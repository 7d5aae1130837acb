+incdir+dv/unit/seq
rtl/lme_pkg.sv
-f rtl/lme_common.f
-f rtl/lme_front.f
dv/unit/seq/tb_lme_seq.sv
