# =============================================================================
# tan_config.mk : OpenROAD flow settings for the network synthesis build
# =============================================================================

export PLATFORM             = asap7
export DESIGN_NAME          = hb_tan_synth
export DESIGN_NICKNAME      = hb_tan_synth

# ---------------------------------------------------------------- sources
# Verilog files of rtl/hb_tan.f and the lists it names, one level deep
TAN_FILES := $(shell cd $(HB_ROOT) && awk \
  '/^-f / { while ((getline line < $$2) > 0) if (line ~ /^rtl\/.*\.v$$/) print line; next } \
   /^rtl\/.*\.v$$/' rtl/hb_tan.f | sed 's|^|$(HB_ROOT)/|')

export VERILOG_FILES        = $(TAN_FILES)
export VERILOG_INCLUDE_DIRS = $(HB_ROOT)/rtl/include
export SDC_FILE             = $(HB_ROOT)/syn/tan.sdc

# ---------------------------------------------------------------- synthesis
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =

# ---------------------------------------------------------------- unit boundaries
# Every root, hub and leaf instance is kept, each with the link ends inside it.
TAN_TOP     = hb_tan_synth
TAN_HUBS    = 0 1 2 3
TAN_LEAVES  = 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15
export SYNTH_KEEP_MODULES   = hb_tan_root$$$(TAN_TOP).u_root \
  hb_tan_hub$$$(TAN_TOP).u_upper \
  $(foreach hub,$(TAN_HUBS),hb_tan_hub$$$(TAN_TOP).g_hub[$(hub)].u_hub) \
  $(foreach leaf,$(TAN_LEAVES),hb_tan_leaf$$$(TAN_TOP).g_leaf[$(leaf)].u_leaf)

# ---------------------------------------------------------------- corners
# slow corner for timing, fast corner for hold
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ---------------------------------------------------------------- floorplan
export CORE_UTILIZATION     = 50
export PLACE_DENSITY        = 0.60
