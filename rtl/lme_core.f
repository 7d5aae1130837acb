rtl/lme_core_ctl.sv
rtl/lme_dispatch_pkg.sv
rtl/lme_dispatch_ring.sv
rtl/lme_dispatch_instr.sv
rtl/lme_dispatch.sv
rtl/lme_mcancel.sv
rtl/lme_pchain.sv
