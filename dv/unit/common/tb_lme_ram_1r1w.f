+incdir+dv/unit/common
-f rtl/lme_common.f
dv/unit/common/tb_lme_ram_1r1w.sv
