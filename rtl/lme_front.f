rtl/lme_seq_merge.sv
rtl/lme_seq.sv
rtl/lme_ingress_slot.sv
rtl/lme_ingress.sv
