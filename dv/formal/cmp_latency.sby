# =============================================================================
# cmp_latency.sby : compare stage drain after the last operation
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . hb_cmp_port.v hb_cmp_compare.v hb_cmp_skid.v hb_cmp_extract.v hb_cmp_map.v hb_cmp_log.v hb_cmp.v hb_cmp_formal.sv --top hb_cmp_formal
prep -top hb_cmp_formal

[files]
rtl/include/hb_defs.vh
rtl/cmp/hb_cmp_port.v
rtl/cmp/hb_cmp_compare.v
rtl/cmp/hb_cmp_skid.v
rtl/cmp/hb_cmp_extract.v
rtl/cmp/hb_cmp_map.v
rtl/cmp/hb_cmp_log.v
rtl/cmp/hb_cmp.v
dv/formal/hb_formal_budget.svh
dv/formal/hb_cmp_formal.sv
