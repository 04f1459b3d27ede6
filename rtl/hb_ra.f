+incdir+rtl/include
rtl/ra/hb_ra_comb.v
rtl/ra/hb_ra_eval.v
rtl/ra/hb_ra.v
