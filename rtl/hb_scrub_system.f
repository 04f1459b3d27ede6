-f rtl/hb_bisr.f
-f rtl/hb_scr.f
rtl/scr/top/hb_scrub_system.v
