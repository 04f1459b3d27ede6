rtl/top/hb_bisr.v
rtl/top/hb_bisr_large.v
rtl/top/hb_bisr_small.v
rtl/top/hb_bisr_net.v
rtl/top/hb_bisr_formal.v
