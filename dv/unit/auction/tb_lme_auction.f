+incdir+dv/unit/common
rtl/lme_pkg.sv
rtl/lme_auction.sv
dv/unit/auction/tb_lme_auction.sv
