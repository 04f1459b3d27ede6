+incdir+rtl/include
rtl/fuse/hb_fuse_read.v
rtl/fuse/hb_fuse_pulse.v
rtl/fuse/hb_fuse_window.v
rtl/fuse/hb_fuse_berger.v
rtl/fuse/hb_fuse_header.v
rtl/fuse/hb_fuse_scan.v
rtl/fuse/hb_fuse_decoder.v
rtl/fuse/hb_fuse_encoder.v
rtl/fuse/hb_fuse_reload.v
rtl/fuse/hb_fuse_program.v
rtl/fuse/hb_fuse.v
