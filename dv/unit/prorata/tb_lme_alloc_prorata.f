rtl/lme_pkg.sv
+incdir+dv/unit/common
-f rtl/lme_common.f
rtl/lme_alloc_prorata_pkg.sv
rtl/lme_alloc_prorata_scan.sv
rtl/lme_alloc_prorata_emit.sv
rtl/lme_alloc_prorata.sv
dv/unit/prorata/tb_lme_alloc_prorata.sv
