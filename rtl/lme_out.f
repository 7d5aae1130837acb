rtl/lme_evgen_queue.sv
rtl/lme_evgen.sv
rtl/lme_egress.sv
rtl/lme_mdtx.sv
