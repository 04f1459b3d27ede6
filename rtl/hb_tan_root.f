+incdir+rtl/include
rtl/tan/root/hb_tan_root_host.v
rtl/tan/root/hb_tan_root_regs.v
rtl/tan/root/hb_tan_root_fuse.v
rtl/tan/root/hb_tan_root_send.v
rtl/tan/root/hb_tan_root.v
