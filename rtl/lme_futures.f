-f rtl/lme_top.f
