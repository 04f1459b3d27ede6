rtl/tan/link/hb_tan_link_rx.v
rtl/tan/link/hb_tan_link_child.v
rtl/tan/link/hb_tan_link_parent.v
