+incdir+rtl/include
rtl/scr/port/hb_scr_port.v
rtl/scr/port/hb_scr_snoop.v
rtl/scr/walk/hb_scr_event.v
rtl/scr/walk/hb_scr_walk.v
rtl/scr/walk/hb_scr_issue.v
rtl/scr/ecc/hb_scr_ecc_syndrome.v
rtl/scr/ecc/hb_scr_ecc_locate.v
rtl/scr/ecc/hb_scr_ecc.v
rtl/scr/ecc/hb_scr_encode.v
rtl/scr/fix/hb_scr_history.v
rtl/scr/fix/hb_scr_fix.v
rtl/scr/chain/hb_scr_chain.v
rtl/scr/chain/hb_scr_chain_mux.v
rtl/scr/alloc/hb_scr_policy.v
rtl/scr/alloc/hb_scr_alloc.v
rtl/scr/mig/hb_scr_mirror.v
rtl/scr/mig/hb_scr_mig_place.v
rtl/scr/mig/hb_scr_mig_track.v
rtl/scr/mig/hb_scr_mig_seq.v
rtl/scr/mig/hb_scr_mig.v
rtl/scr/log/hb_scr_log_ram.v
rtl/scr/log/hb_scr_counters.v
rtl/scr/log/hb_scr_log.v
rtl/scr/csr/hb_scr_csr.v
rtl/scr/top/hb_scr_macro_mux.v
rtl/scr/top/hb_scrub.v
rtl/scr/top/hb_scrub_large.v
rtl/scr/top/hb_scrub_small.v
rtl/scr/top/hb_scrub_formal.v
