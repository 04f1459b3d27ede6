+incdir+rtl/include
rtl/bist/hb_bist.v
