+incdir+rtl/include
rtl/fc/hb_fc_rule.v
rtl/fc/hb_fc_match.v
rtl/fc/hb_fc_seed.v
rtl/fc/hb_fc_update.v
rtl/fc/hb_fc.v
