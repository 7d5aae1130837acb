# tops of make synth and make pnr

# until lme_top and its file lists are wired, synthesis takes each unit top at its own default (full) sizes
SYNTH_TOPS ?= lme_seq lme_pretrade lme_freelist lme_journal lme_regs lme_evgen lme_mdtx lme_egress lme_ingress lme_dispatch

# layout at reduced sizes, unit tops and the shipped builds, all from syn/config.mk and syn/lme_top.sdc
PNR_TOPS ?= lme_regs lme_freelist lme_journal lme_seq lme_match equities futures
lme_regs_PNR_PARAMS := -GNUM_GATEWAYS=2 -GNUM_INSTRUMENTS=4 -GNUM_PARTICIPANTS=16
lme_freelist_PNR_PARAMS := -GNUM_ORDERS=1024
lme_journal_PNR_PARAMS := -GDEPTH=64
lme_seq_PNR_PARAMS := -GNUM_GATEWAYS=2 -GHOLD_DEPTH=16
lme_match_PNR_PARAMS := -GNUM_INSTRUMENTS=4 -GNUM_ORDERS=1024 -GNUM_LEVELS=1024 -GLADDER_TICKS=512 -GNUM_CONTEXTS=4

# the shipped builds at the reduced sizes, each in its own allocation mode
PNR_REDUCED := -GNUM_GATEWAYS=2 -GNUM_INSTRUMENTS=4 -GNUM_ORDERS=1024 -GNUM_LEVELS=1024 -GLADDER_TICKS=512 -GNUM_PARTICIPANTS=16 \
	-GNUM_CONTEXTS=4 -GHOLD_DEPTH=16 -GPENDING_DEPTH=16 -GREPORT_DEPTH=16
equities_PNR_PARAMS := -GALLOC_MODE=0 $(PNR_REDUCED)
futures_PNR_PARAMS := -GALLOC_MODE=1 $(PNR_REDUCED)
