# shipped builds of lme_top, each a file list and a parameter set
# ALLOC_MODE takes the numbers of lme_pkg (0 ALLOC_PRICE_TIME, 1 ALLOC_PRO_RATA) because Verilator reads only literals after -G
BUILDS := equities futures

equities_FILES := rtl/lme_equities.f
equities_PARAMS := -GALLOC_MODE=0 -GNUM_GATEWAYS=8 -GNUM_INSTRUMENTS=512 -GNUM_ORDERS=65536 -GNUM_LEVELS=16384 -GLADDER_TICKS=2048

futures_FILES := rtl/lme_futures.f
futures_PARAMS := -GALLOC_MODE=1 -GNUM_GATEWAYS=16 -GNUM_INSTRUMENTS=128 -GNUM_ORDERS=32768 -GNUM_LEVELS=8192 -GLADDER_TICKS=2048

# corners of the parameter range, checked by lint and elab only
CORNERS := range_small range_large range_mixed_a range_mixed_b

range_small_FILES := rtl/lme_equities.f
range_small_PARAMS := -GALLOC_MODE=0 -GNUM_GATEWAYS=2 -GNUM_INSTRUMENTS=1 -GNUM_ORDERS=1024 -GNUM_LEVELS=1024 -GLADDER_TICKS=512 \
	-GNUM_PARTICIPANTS=16 -GNUM_CONTEXTS=4 -GHOLD_DEPTH=16 -GPENDING_DEPTH=16 -GREPORT_DEPTH=16

range_large_FILES := rtl/lme_futures.f
range_large_PARAMS := -GALLOC_MODE=1 -GNUM_GATEWAYS=16 -GNUM_INSTRUMENTS=4096 -GNUM_ORDERS=262144 -GNUM_LEVELS=65536 -GLADDER_TICKS=8192 \
	-GNUM_PARTICIPANTS=1024 -GNUM_CONTEXTS=16 -GHOLD_DEPTH=512 -GPENDING_DEPTH=1024 -GREPORT_DEPTH=1024

range_mixed_a_FILES := rtl/lme_equities.f
range_mixed_a_PARAMS := -GALLOC_MODE=0 -GNUM_GATEWAYS=16 -GNUM_INSTRUMENTS=1 -GNUM_ORDERS=262144 -GNUM_LEVELS=1024 -GLADDER_TICKS=8192 \
	-GNUM_PARTICIPANTS=256 -GNUM_CONTEXTS=8 -GHOLD_DEPTH=512 -GPENDING_DEPTH=256 -GREPORT_DEPTH=1024

range_mixed_b_FILES := rtl/lme_futures.f
range_mixed_b_PARAMS := -GALLOC_MODE=1 -GNUM_GATEWAYS=2 -GNUM_INSTRUMENTS=4096 -GNUM_ORDERS=1024 -GNUM_LEVELS=65536 -GLADDER_TICKS=512 \
	-GNUM_PARTICIPANTS=1024 -GNUM_CONTEXTS=16 -GHOLD_DEPTH=16 -GPENDING_DEPTH=1024 -GREPORT_DEPTH=16

# corners whose check fails on the design, run and shown by make lint but not counted
lint_KNOWN := range_small range_mixed_a
lint_KNOWN_REASON := with NUM_INSTRUMENTS = 1 slang refuses a shift by one of a one-bit instrument or bank index (-Wshift-count-overflow) in lme_dispatch, lme_mdtx and lme_ram_pdp
