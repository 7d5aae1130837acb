rtl/lme_pkg.sv
-f rtl/lme_common.f
-f rtl/lme_front.f
-f rtl/lme_alloc.f
-f rtl/lme_core.f
-f rtl/lme_match.f
-f rtl/lme_out.f
-f rtl/lme_replay.f
-f rtl/lme_hash.f
rtl/lme_journal.sv
rtl/lme_regs.sv
rtl/lme_host.sv
rtl/lme_top.sv
