# M020: >= becomes > in the marker stamp compare of lme_ingress

[gold]
read_slang --ignore-assertions --keep-hierarchy --top lme_ingress rtl/lme_pkg.sv -f rtl/lme_common.f rtl/lme_ingress_slot.sv rtl/lme_ingress.sv
prep -top lme_ingress
blackbox lme_ingress_slot* lme_fifo* lme_ram_1r1w*

[gate]
exec -expect-return 0 -- python3 scripts/mutants.py mutate --id M020 --out build/proofs/M020/rtl
read_slang --ignore-assertions --keep-hierarchy --top lme_ingress rtl/lme_pkg.sv -f rtl/lme_common.f rtl/lme_ingress_slot.sv build/proofs/M020/rtl/lme_ingress.sv
prep -top lme_ingress
blackbox lme_ingress_slot* lme_fifo* lme_ram_1r1w*

# the changed compare differs, the stamp it selects does not
[match *]
gold-nomatch marker_above_last
gate-nomatch marker_above_last

# one partition, registers still cut points
[collect *]
group *

[strategy sat]
use sat
depth 1
