-f rtl/hb_bisr.f
-f rtl/hb_tan.f
rtl/tan/top/hb_tan_test.v
