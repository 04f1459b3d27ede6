# =============================================================================
# fuse_window.sby : fuse pulses inside the program window
# =============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . hb_fuse_read.v hb_fuse_pulse.v hb_fuse_window.v hb_fuse_berger.v hb_fuse_header.v hb_fuse_scan.v hb_fuse_decoder.v hb_fuse_encoder.v hb_fuse_reload.v hb_fuse_program.v hb_fuse.v hb_fuse_formal.sv --top hb_fuse_formal
prep -top hb_fuse_formal

[files]
rtl/include/hb_defs.vh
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
dv/formal/hb_formal_budget.svh
dv/formal/hb_fuse_formal.sv
