rtl/lme_alloc_prorata_pkg.sv
rtl/lme_match_pkg.sv
rtl/lme_auction.sv
rtl/lme_auction_read.sv
rtl/lme_auction_fill.sv
rtl/lme_auction_walk.sv
rtl/lme_price_time_fill.sv
rtl/lme_alloc_prorata_scan.sv
rtl/lme_alloc_prorata_emit.sv
rtl/lme_alloc_prorata.sv
rtl/lme_match_top_order.sv
rtl/lme_match_prorata.sv
rtl/lme_ostore.sv
rtl/lme_match_bucket_hash.sv
rtl/lme_match_issue.sv
rtl/lme_match_walk.sv
rtl/lme_match_stop.sv
rtl/lme_match_head.sv
rtl/lme_match_enter.sv
rtl/lme_match_exec.sv
rtl/lme_match_hash.sv
rtl/lme_match_book.sv
rtl/lme_match.sv
