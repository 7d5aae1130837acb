-f rtl/lme_common.f
rtl/lme_seq_merge.sv
rtl/lme_seq.sv
