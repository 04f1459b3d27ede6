+incdir+rtl/include
-f rtl/hb_bist.f
-f rtl/hb_cmp.f
-f rtl/hb_fc.f
-f rtl/hb_ra.f
-f rtl/hb_rep.f
-f rtl/hb_fuse.f
-f rtl/hb_csr.f
-f rtl/hb_top.f
