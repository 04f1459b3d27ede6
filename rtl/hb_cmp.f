+incdir+rtl/include
rtl/cmp/hb_cmp_port.v
rtl/cmp/hb_cmp_compare.v
rtl/cmp/hb_cmp_skid.v
rtl/cmp/hb_cmp_extract.v
rtl/cmp/hb_cmp_map.v
rtl/cmp/hb_cmp_log.v
rtl/cmp/hb_cmp.v
