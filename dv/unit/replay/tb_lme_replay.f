+incdir+dv/unit/common
rtl/lme_pkg.sv
-f rtl/lme_common.f
-f rtl/lme_replay.f
rtl/lme_journal.sv
dv/unit/replay/tb_lme_replay.sv
