+incdir+dv/unit/common
-f rtl/lme_common.f
dv/unit/common/tb_lme_prio_enc.sv
