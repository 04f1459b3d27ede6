# =============================================================================
# config.mk : OpenROAD flow settings for the large build
# =============================================================================

export PLATFORM           = asap7
export DESIGN_NAME        = hb_bisr_large
export DESIGN_NICKNAME    = hb_bisr_large

export VERILOG_FILES      = $(shell sed -n 's|^\(rtl/.*\.v\)$$|$(HB_ROOT)/\1|p' $(HB_WORK)/files.txt)
export VERILOG_INCLUDE_DIRS = $(HB_ROOT)/rtl/include
export SDC_FILE           = $(HB_ROOT)/syn/hb_bisr.sdc

# slang front end; without -noabc the adders become slow ripple chains
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# unit boundaries kept so that cells are counted per unit
HB_UNITS = bist cmp fc ra rep fuse csr
export SYNTH_KEEP_MODULES = $(foreach unit,$(HB_UNITS),hb_$(unit)$$hb_bisr_large.u_bisr.u_$(unit))

# slow corner for timing, fast corner for hold
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION   = 50
export PLACE_DENSITY      = 0.60
