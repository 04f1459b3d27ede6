# =============================================================================
# tan_tests.mk : access network testbench builds and the tan-test target
# =============================================================================

ifndef TAN_TESTS_INCLUDED
TAN_TESTS_INCLUDED := 1

TAN_VERILATOR ?= verilator
TAN_JOBS      ?= 2
TAN_BUILD     ?= build/tan

# Every register without a reset starts from its own random value, drawn
# from the run's +verilator+seed.
TAN_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique \
             -Irtl/include -Idv/tan/tb -Idv/tan/model -Idv/tan/tests -j $(TAN_JOBS)

TAN_SHARED := dv/tan/model/hb_tan_ref_pkg.sv dv/tan/tb/hb_tan_tb_pkg.sv \
              dv/tan/tb/hb_tan_host_if.sv dv/tan/tb/hb_tan_fuse_box.sv
TAN_STRESS := dv/tan/tb/hb_tan_leaf_if.sv dv/tan/tb/hb_tan_stress_pkg.sv \
              dv/tan/tb/hb_tan_apb_slave.sv dv/tan/tests/hb_tan_stress_tests_pkg.sv \
              dv/tan/tests/hb_tan_cover_tests_pkg.sv dv/tan/tb/tb_tan_stress.sv
TAN_SVA    := $(wildcard dv/tan/sva/*.sv)
TAN_DEPS   := $(wildcard rtl/hb_tan*.f rtl/tan/*/*.v rtl/include/hb_tan*.vh) $(TAN_SVA) \
              $(wildcard dv/tan/tb/* dv/tan/model/* dv/tan/tests/*.sv) dv/coverage.vlt

# ------------------------------------------------------------------ test list
TAN_TESTS := $(shell sed -e 's/\#.*//' dv/tan/tests/stress.runs)

# -------------------------------------------------------------------- builds
# Each build removes its old binary first, so a failed build leaves none to
# run and every run of that build fails. The compiler output goes to the
# build's log, and its tail is shown when the build fails.
# The stress binary takes the coverage flags of dv/coverage.mk, so make
# coverage reuses the data files of make test. Read alone, as the mutant
# runs do, this file builds it without them. The flags of the last build are
# kept beside it, and a change rebuilds it.
$(TAN_BUILD)/stress/flags.txt: tan-flags-check
	@mkdir -p $(@D)
	@echo '$(COVERAGE_FLAGS)' | cmp -s - $@ || echo '$(COVERAGE_FLAGS)' > $@

tan-flags-check:

$(TAN_BUILD)/stress/Vtb_tan_stress: $(TAN_DEPS) $(TAN_BUILD)/stress/flags.txt
	@mkdir -p $(TAN_BUILD)/stress
	@rm -f $@
	@$(TAN_VERILATOR) $(TAN_FLAGS) $(COVERAGE_FLAGS) --top-module tb_tan_stress \
	    -Mdir $(TAN_BUILD)/stress \
	    -f rtl/hb_tan.f $(TAN_SHARED) $(TAN_STRESS) $(TAN_SVA) \
	    > $(TAN_BUILD)/stress/build.log 2>&1 || { tail -20 $(TAN_BUILD)/stress/build.log; false; }

$(TAN_BUILD)/ref/Vtan_ref_selftest: $(TAN_SHARED) dv/tan/tb/hb_tan_fuse_box_model.svh \
                                     dv/tan/tests/tan_ref_selftest.sv
	@mkdir -p $(TAN_BUILD)/ref
	@rm -f $@
	@$(TAN_VERILATOR) $(TAN_FLAGS) --top-module tan_ref_selftest -Mdir $(TAN_BUILD)/ref \
	    $(TAN_SHARED) dv/tan/tests/tan_ref_selftest.sv \
	    > $(TAN_BUILD)/ref/build.log 2>&1 || { tail -20 $(TAN_BUILD)/ref/build.log; false; }

.PHONY: tan-test tan-build tan-list
tan-build: $(TAN_BUILD)/stress/Vtb_tan_stress $(TAN_BUILD)/ref/Vtan_ref_selftest

# A failed build still runs the script, which reports every missing binary
# as a failed run.
tan-test:
	-@$(MAKE) --no-print-directory -s -f $(firstword $(MAKEFILE_LIST)) tan-build
	@TAN_BUILD=$(TAN_BUILD) scripts/run_tan_tests.sh $(TAN_TESTS)

tan-list:
	@echo $(TAN_TESTS)
endif
