# M013: < becomes <= on the participant table address of lme_pretrade, at default sizes

[gold]
read_slang --ignore-assertions --keep-hierarchy --top lme_pretrade rtl/lme_pkg.sv -f rtl/lme_common.f rtl/lme_pretrade_access.sv rtl/lme_pretrade_ref.sv rtl/lme_pretrade_table.sv rtl/lme_pretrade_payload.sv rtl/lme_pretrade_divide.sv rtl/lme_pretrade.sv
prep -top lme_pretrade
blackbox lme_pretrade_access* lme_pretrade_ref* lme_pretrade_table* lme_pretrade_payload* lme_pretrade_divide* lme_sweep* lme_div* lme_ram_sp* lme_ram_1r1w* lme_fifo* lme_crc64*

[gate]
exec -expect-return 0 -- python3 scripts/mutants.py mutate --id M013 --out build/proofs/M013/rtl
read_slang --ignore-assertions --keep-hierarchy --top lme_pretrade rtl/lme_pkg.sv -f rtl/lme_common.f rtl/lme_pretrade_access.sv rtl/lme_pretrade_ref.sv rtl/lme_pretrade_table.sv rtl/lme_pretrade_payload.sv rtl/lme_pretrade_divide.sv build/proofs/M013/rtl/lme_pretrade.sv
prep -top lme_pretrade
blackbox lme_pretrade_access* lme_pretrade_ref* lme_pretrade_table* lme_pretrade_payload* lme_pretrade_divide* lme_sweep* lme_div* lme_ram_sp* lme_ram_1r1w* lme_fifo* lme_crc64*

# named nets in one partition, registers still cut points
[collect *]
group *

[strategy sat]
use sat
depth 1
