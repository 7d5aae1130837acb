+incdir+dv/unit/common
rtl/lme_pkg.sv
rtl/lme_alloc_prorata_pkg.sv
rtl/lme_match_pkg.sv
rtl/lme_auction.sv
rtl/lme_auction_read.sv
rtl/lme_auction_fill.sv
rtl/lme_auction_walk.sv
dv/unit/auction/tb_lme_auction_walk.sv
