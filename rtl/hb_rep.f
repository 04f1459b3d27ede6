+incdir+rtl/include
rtl/rep/hb_rep_ring.v
rtl/rep/hb_rep.v
