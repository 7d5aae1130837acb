-f rtl/lme_top.f
-f dv/tb/tb_files.f
