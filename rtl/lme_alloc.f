rtl/lme_freelist.sv
rtl/lme_pretrade_access.sv
rtl/lme_pretrade_ref.sv
rtl/lme_pretrade_table.sv
rtl/lme_pretrade_payload.sv
rtl/lme_pretrade_divide.sv
rtl/lme_pretrade.sv
