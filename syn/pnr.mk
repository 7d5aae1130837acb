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

# units kept as modules by synthesis, so that a netlist too large for one equivalence run is proved
# unit by unit: every unit of the block diagram, and in the matching core its stages, book store,
# allocation and auction units and RAM wrappers, whose flops make most of its cells at these sizes.
# The record check units (lme_crc64) are kept as well. Where synthesis merged the two checks of the journal
# or of the replay unit into one network of exclusive ors, that unit's proof gave no answer in its budget.
MATCH_UNITS := lme_match_issue lme_match_bucket_hash lme_match_exec lme_match_hash lme_auction_walk lme_auction lme_price_time_fill lme_ostore lme_ram_pdp
TOP_UNITS := lme_regs lme_ingress lme_seq lme_replay lme_freelist lme_pretrade lme_core_ctl lme_dispatch lme_journal \
	lme_match lme_hash lme_pchain lme_mcancel lme_evgen lme_egress lme_mdtx lme_crc64 lme_crc64_zeros
# The pro-rata units are flattened into lme_match and proved with it. Kept apart, each was built
# with the shorter wires of its own size, and the reduced futures synthesis missed the layout
# estimate by 72 to 280 ps on paths inside them or at their ports, where flattened it met it.
lme_match_PNR_KEEP := $(MATCH_UNITS)
equities_PNR_KEEP := $(TOP_UNITS) $(MATCH_UNITS)
futures_PNR_KEEP := $(TOP_UNITS) $(MATCH_UNITS)
# the handle allocator keeps its RAM wrapper, so that a small top runs the hierarchical path
lme_freelist_PNR_KEEP := lme_ram_1r1w
