-f rtl/lme_common.f
rtl/lme_hash.sv
