# =============================================================================
# scr_sys.mk : system and chain multiplexer benches of the scrub engine
# =============================================================================

ifndef SCR_SYS_INCLUDED
SCR_SYS_INCLUDED := 1

SCR_SYS_MK        := $(lastword $(MAKEFILE_LIST))
SCR_SYS_VERILATOR ?= verilator
SCR_SYS_DIR       ?= build/scr_sys
SCR_SYS_RUNS      := $(shell sed -e 's/\#.*//' dv/scr/sys/scr_sys.runs)

SCR_SYS_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique -j 2 \
                 -Irtl/include -Idv/tb -Idv/model -Idv/scr/model -Idv/scr/sys

# ------------------------------------------------------------ system bench
SCR_SYS_SRC := dv/model/hb_ref_pkg.sv dv/tb/hb_tb_if.sv dv/tb/hb_tb_pkg.sv \
               dv/scr/model/hb_scr_ref_pkg.sv dv/scr/sys/hb_scr_sys_if.sv \
               dv/scr/sys/hb_scr_sys_pkg.sv dv/tb/hb_sram_macro.sv dv/tb/hb_fuse_array.sv \
               dv/scr/sys/tb_scr_sys.sv
SCR_SYS_SVA := $(wildcard dv/sva/*.sv dv/scr/sva/*.sv)

# ----------------------------------------------------- multiplexer bench
# Only the checkers bound to the multiplexer come in, so the bench does not
# wait for the rest of the engine.
SCR_MUX_SRC := rtl/scr/chain/hb_scr_chain_mux.v dv/scr/sys/tb_scr_chain_mux.sv
SCR_MUX_SVA := $(shell grep -l 'bind *hb_scr_chain_mux' dv/scr/sva/*.sv 2>/dev/null)

SCR_SYS_DEPS := $(wildcard rtl/*.f rtl/*/*.v rtl/scr/*/*.v rtl/include/*.vh dv/tb/* dv/model/* \
                  dv/scr/model/* dv/scr/sys/*) $(SCR_SYS_SVA)

.PHONY: scr-sys-test scr-sys-build

# A failed build leaves no binary, so every run of that bench fails.
$(SCR_SYS_DIR)/sys/Vtb_scr_sys: $(SCR_SYS_DEPS)
	@mkdir -p $(@D)
	@rm -f $@
	@$(SCR_SYS_VERILATOR) $(SCR_SYS_FLAGS) --top-module tb_scr_sys -Mdir $(@D) \
	    -f rtl/hb_scrub_system.f $(SCR_SYS_SRC) $(SCR_SYS_SVA) > $(@D)/build.log 2>&1 || \
	    { tail -20 $(@D)/build.log; true; }

$(SCR_SYS_DIR)/mux/Vtb_scr_chain_mux: $(SCR_SYS_DEPS)
	@mkdir -p $(@D)
	@rm -f $@
	@$(SCR_SYS_VERILATOR) $(SCR_SYS_FLAGS) --top-module tb_scr_chain_mux -Mdir $(@D) \
	    $(SCR_MUX_SRC) $(SCR_MUX_SVA) > $(@D)/build.log 2>&1 || \
	    { tail -20 $(@D)/build.log; true; }

scr-sys-build: $(SCR_SYS_DIR)/sys/Vtb_scr_sys $(SCR_SYS_DIR)/mux/Vtb_scr_chain_mux

scr-sys-test:
	-@$(MAKE) --no-print-directory -s -f $(SCR_SYS_MK) scr-sys-build
	@SCR_SYS_DIR=$(SCR_SYS_DIR) dv/scr/sys/run_scr_sys.sh $(SCR_SYS_RUNS)
endif
