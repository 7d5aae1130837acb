# unit tops that lint and elab check on their own, each read from rtl/lme_pkg.sv and rtl/<unit>.sv,
# with the modules below it found by file name in rtl/ and rtl/macros/
UNIT_TOPS := lme_crc64 lme_crc64_zeros lme_div lme_fifo lme_fifo_sram lme_prio_enc lme_ram_1r1w lme_ram_pdp lme_ram_sp lme_rr_arb lme_evgen lme_egress lme_mdtx lme_replay lme_ingress lme_seq lme_freelist lme_pretrade lme_journal lme_regs lme_hash lme_mcancel lme_alloc_prorata lme_auction

# units whose mutant rows run in CI, added once the unit's own tests pass
MUTANT_UNITS := common ingress seq freelist pretrade replay journal out dispatch pchain regs match walker hash prorata auction
UNIT_TOPS += lme_host
