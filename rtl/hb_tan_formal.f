+incdir+rtl/include
-f rtl/hb_tan_link.f
-f rtl/hb_tan_leaf.f
-f rtl/hb_tan_hub.f
-f rtl/hb_tan_root.f
rtl/tan/top/hb_tan_window_check.v
rtl/tan/top/hb_tan_range_check.v
rtl/tan/top/hb_tan_formal.v
