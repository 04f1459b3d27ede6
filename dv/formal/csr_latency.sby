# =============================================================================
# csr_latency.sby : analysis start after both done pulses
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . hb_csr_seq.v hb_csr_formal.sv --top hb_csr_formal
prep -top hb_csr_formal

[files]
rtl/include/hb_defs.vh
rtl/csr/hb_csr_seq.v
dv/formal/hb_formal_budget.svh
dv/formal/hb_csr_formal.sv
