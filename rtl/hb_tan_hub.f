+incdir+rtl/include
rtl/tan/hub/hb_tan_hub.v
