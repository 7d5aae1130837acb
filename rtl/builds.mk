# shipped builds of lme_top, each a file list and a parameter set
# ALLOC_MODE takes the numbers of lme_pkg (0 ALLOC_PRICE_TIME, 1 ALLOC_PRO_RATA) because Verilator reads only literals after -G
BUILDS := equities futures

equities_FILES := rtl/lme_equities.f
equities_PARAMS := -GALLOC_MODE=0 -GNUM_GATEWAYS=8 -GNUM_INSTRUMENTS=512 -GNUM_ORDERS=65536 -GNUM_LEVELS=16384 -GLADDER_TICKS=2048

futures_FILES := rtl/lme_futures.f
futures_PARAMS := -GALLOC_MODE=1 -GNUM_GATEWAYS=16 -GNUM_INSTRUMENTS=128 -GNUM_ORDERS=32768 -GNUM_LEVELS=8192 -GLADDER_TICKS=2048
