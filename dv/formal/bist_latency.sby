# =============================================================================
# bist_latency.sby : sequencer done after the last operation
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . hb_bist.v hb_bist_formal.sv --top hb_bist_formal
prep -top hb_bist_formal

[files]
rtl/include/hb_defs.vh
rtl/bist/hb_bist.v
dv/formal/hb_formal_budget.svh
dv/formal/hb_bist_formal.sv
