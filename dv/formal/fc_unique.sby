# =============================================================================
# fc_unique.sby : no cell held twice in the collector
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D HB_PROVE_UNIQUE -I . hb_fc_rule.v hb_fc_match.v hb_fc_seed.v hb_fc_update.v hb_fc.v hb_fc_formal.sv --top hb_fc_formal
prep -top hb_fc_formal

[files]
rtl/include/hb_defs.vh
rtl/fc/hb_fc_rule.v
rtl/fc/hb_fc_match.v
rtl/fc/hb_fc_seed.v
rtl/fc/hb_fc_update.v
rtl/fc/hb_fc.v
dv/formal/hb_formal_budget.svh
dv/formal/hb_fc_formal.sv
