# =============================================================================
# tan_credit.sby : link credits and buffers conserved
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D HB_PROVE_CREDIT -I . hb_tan_link_rx.v hb_tan_link_child.v hb_tan_link_parent.v hb_tan_leaf.v hb_tan_hub.v hb_tan_root_host.v hb_tan_root_regs.v hb_tan_root_fuse.v hb_tan_root_send.v hb_tan_root.v hb_tan_window_check.v hb_tan_range_check.v hb_tan_formal.v hb_tan_net_formal.sv --top hb_tan_net_formal
prep -top hb_tan_net_formal
# Partial buffer writes leave x in lanes that are never written, which the
# AIGER back end refuses, so those bits are tied to zero.
techmap -map +/techmap.v t:$shiftx
setundef -zero

[files]
rtl/include/hb_tan_defs.vh
rtl/tan/link/hb_tan_link_rx.v
rtl/tan/link/hb_tan_link_child.v
rtl/tan/link/hb_tan_link_parent.v
rtl/tan/leaf/hb_tan_leaf.v
rtl/tan/hub/hb_tan_hub.v
rtl/tan/root/hb_tan_root_host.v
rtl/tan/root/hb_tan_root_regs.v
rtl/tan/root/hb_tan_root_fuse.v
rtl/tan/root/hb_tan_root_send.v
rtl/tan/root/hb_tan_root.v
rtl/tan/top/hb_tan_window_check.v
rtl/tan/top/hb_tan_range_check.v
rtl/tan/top/hb_tan_formal.v
dv/formal/hb_tan_net_formal.sv
