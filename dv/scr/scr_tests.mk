# =============================================================================
# scr_tests.mk : scrub engine testbench builds and the scr-test target
# =============================================================================

ifndef SCR_TESTS_INCLUDED
SCR_TESTS_INCLUDED := 1

SCR_VERILATOR ?= verilator
SCR_JOBS      ?= 2
SCR_BUILD     ?= build/scr

# Every register without a reset starts from its own random value, drawn
# from the run's +verilator+seed.
SCR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique \
             -Irtl/include -Idv/tb -Idv/scr/tb -Idv/scr/model -Idv/scr/tests -j $(SCR_JOBS)

SCR_MODEL  := dv/scr/model/hb_scr_ref_pkg.sv
SCR_COMMON := $(SCR_MODEL) dv/scr/tb/hb_scr_tb_if.sv dv/scr/tb/hb_scr_tb_pkg.sv \
              dv/scr/tests/hb_scr_tests_pkg.sv dv/scr/tb/hb_scr_sram_macro.sv
SCR_SVA    := $(wildcard dv/scr/sva/*.sv)
SCR_DEPS   := $(wildcard rtl/hb_scr.f rtl/scr/*/*.v rtl/include/hb_scr*.vh) $(SCR_SVA) \
              $(wildcard dv/scr/tb/* dv/scr/model/* dv/scr/tests/*.sv dv/scr/tests/*.svh) \
              dv/tb/hb_sram_model.svh dv/tb/hb_rng.svh

# ------------------------------------------------------------------ test list
# Lines are test:seed for the small build or large/test:seed.
SCR_RUNS := $(shell sed -e 's/\#.*//' dv/scr/tests/scrub.runs)

# -------------------------------------------------------------------- builds
# Each build removes its old binary first, so a failed build leaves none to
# run and every run of that build fails.
$(SCR_BUILD)/small/Vtb_scr_small: $(SCR_DEPS) dv/scr/tb/tb_scr_small.sv
	@mkdir -p $(@D)
	@rm -f $@
	@$(SCR_VERILATOR) $(SCR_FLAGS) --top-module tb_scr_small -Mdir $(@D) \
	    -f rtl/hb_scr.f $(SCR_COMMON) $(SCR_SVA) dv/scr/tb/tb_scr_small.sv \
	    > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; false; }

$(SCR_BUILD)/large/Vtb_scr_large: $(SCR_DEPS) dv/scr/tb/tb_scr_large.sv
	@mkdir -p $(@D)
	@rm -f $@
	@$(SCR_VERILATOR) $(SCR_FLAGS) --top-module tb_scr_large -Mdir $(@D) \
	    -f rtl/hb_scr.f $(SCR_COMMON) $(SCR_SVA) dv/scr/tb/tb_scr_large.sv \
	    > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; false; }

$(SCR_BUILD)/ref/Vscr_ref_selftest: $(SCR_MODEL) dv/scr/tests/scr_ref_selftest.sv
	@mkdir -p $(@D)
	@rm -f $@
	@$(SCR_VERILATOR) $(SCR_FLAGS) --top-module scr_ref_selftest -Mdir $(@D) \
	    $(SCR_MODEL) dv/scr/tests/scr_ref_selftest.sv \
	    > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; false; }

.PHONY: scr-test scr-build scr-list
scr-build:
	-@$(MAKE) --no-print-directory -s -f $(firstword $(MAKEFILE_LIST)) \
	    $(SCR_BUILD)/ref/Vscr_ref_selftest
	-@$(MAKE) --no-print-directory -s -f $(firstword $(MAKEFILE_LIST)) \
	    $(SCR_BUILD)/small/Vtb_scr_small
	-@$(MAKE) --no-print-directory -s -f $(firstword $(MAKEFILE_LIST)) \
	    $(SCR_BUILD)/large/Vtb_scr_large

# A failed build still runs the script, which reports every missing binary
# as a failed run.
scr-test: scr-build
	@SCR_BUILD=$(SCR_BUILD) dv/scr/run_scr_tests.sh $(SCR_RUNS)

scr-list:
	@echo $(SCR_RUNS)
endif
