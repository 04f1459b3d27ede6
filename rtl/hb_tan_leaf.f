rtl/tan/leaf/hb_tan_leaf.v
