rtl/lme_hash.sv
