# M038: the reset value of high_end_r in lme_auction becomes 1'b1, at default sizes

# both designs start from the state that one reset cycle leaves
[gold]
read_slang --ignore-assertions --top lme_auction rtl/lme_pkg.sv rtl/lme_auction.sv
prep -top lme_auction
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w lme_auction

[gate]
exec -expect-return 0 -- python3 scripts/mutants.py mutate --id M038 --out build/proofs/M038/rtl
read_slang --ignore-assertions --top lme_auction rtl/lme_pkg.sv build/proofs/M038/rtl/lme_auction.sv
prep -top lme_auction
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w lme_auction

# the flag differs while idle, so it, its reader and the state register stay inside each partition
[match *]
gold-nomatch high_end_r
gate-nomatch high_end_r
gold-nomatch met
gate-nomatch met
gold-nomatch state_r
gate-nomatch state_r

# unbounded, k-induction cannot close it
[strategy pdr]
use sby
engine abc pdr
depth 1
