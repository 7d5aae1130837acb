# M116: the reset value of beat_extension_r in lme_journal becomes '1, at default sizes

# both designs start from the state that one reset cycle leaves
[gold]
read_slang --ignore-assertions --keep-hierarchy --top lme_journal rtl/lme_pkg.sv -f rtl/lme_common.f rtl/lme_journal.sv
prep -top lme_journal
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w lme_journal
blackbox lme_fifo* lme_crc64*

[gate]
exec -expect-return 0 -- python3 scripts/mutants.py mutate --id M116 --out build/proofs/M116/rtl
read_slang --ignore-assertions --keep-hierarchy --top lme_journal rtl/lme_pkg.sv -f rtl/lme_common.f build/proofs/M116/rtl/lme_journal.sv
prep -top lme_journal
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w lme_journal
blackbox lme_fifo* lme_crc64*

# The register differs until the first record is taken, so it stays inside each partition with
# the beat state and handshake that decide when it is read, whatever names they go by.
[match *]
gold-nomatch beat_extension_r
gate-nomatch beat_extension_r
gold-nomatch beat_extra
gate-nomatch beat_extra
gold-nomatch beat_valid_r
gate-nomatch beat_valid_r
gold-nomatch beat_index_r
gate-nomatch beat_index_r
gold-nomatch beat_last
gate-nomatch beat_last

# the ports and the ready, which eqy always matches, are not cut inside the output's partition
[partition *]
merge o_tdata o_tvalid
merge o_tdata o_tlast
merge o_tdata fifo_out_ready

[strategy pdr]
use sby
engine abc pdr
depth 1
