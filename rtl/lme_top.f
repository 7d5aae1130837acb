rtl/lme_pkg.sv
-f rtl/lme_common.f
rtl/lme_seq_merge.sv
rtl/lme_seq.sv
rtl/lme_ingress_slot.sv
rtl/lme_ingress.sv
rtl/lme_freelist.sv
rtl/lme_pretrade_ref.sv
rtl/lme_pretrade_table.sv
rtl/lme_pretrade_payload.sv
rtl/lme_pretrade.sv
rtl/lme_core_ctl.sv
rtl/lme_dispatch_pkg.sv
rtl/lme_dispatch_ring.sv
rtl/lme_dispatch_instr.sv
rtl/lme_dispatch.sv
rtl/lme_mcancel.sv
rtl/lme_pchain.sv
rtl/lme_match_pkg.sv
rtl/lme_auction.sv
rtl/lme_auction_read.sv
rtl/lme_auction_fill.sv
rtl/lme_auction_walk.sv
rtl/lme_alloc_fifo.sv
rtl/lme_alloc_prorata_pkg.sv
rtl/lme_alloc_prorata_scan.sv
rtl/lme_alloc_prorata_emit.sv
rtl/lme_alloc_prorata.sv
rtl/lme_match_top_order.sv
rtl/lme_match_prorata.sv
rtl/lme_ostore.sv
rtl/lme_match_issue.sv
rtl/lme_match_walk.sv
rtl/lme_match_head.sv
rtl/lme_match_enter.sv
rtl/lme_match_exec.sv
rtl/lme_match_hash.sv
rtl/lme_match.sv
rtl/lme_evgen_queue.sv
rtl/lme_evgen.sv
rtl/lme_egress.sv
rtl/lme_mdtx.sv
rtl/lme_replay.sv
rtl/lme_hash.sv
rtl/lme_journal.sv
rtl/lme_regs.sv
rtl/lme_top.sv
