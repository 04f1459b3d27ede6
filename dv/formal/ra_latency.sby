# =============================================================================
# ra_latency.sby : analyzer done within its span
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . hb_ra_comb.v hb_ra_eval.v hb_ra.v hb_ra_formal.sv --top hb_ra_formal
prep -top hb_ra_formal

[files]
rtl/include/hb_defs.vh
rtl/ra/hb_ra_comb.v
rtl/ra/hb_ra_eval.v
rtl/ra/hb_ra.v
dv/formal/hb_formal_budget.svh
dv/formal/hb_ra_formal.sv
