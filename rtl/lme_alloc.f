rtl/lme_freelist.sv
