# =============================================================================
# unit.mk : hb_fc and hb_ra unit testbench builds and runs
# =============================================================================

UNIT_VERILATOR ?= verilator
UNIT_JOBS      ?= 4

UNIT_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
              -Irtl/include -Idv/model -Idv/unit -j $(UNIT_JOBS) --top-module tb_fc_ra

UNIT_RTL  := -f rtl/hb_fc.f -f rtl/hb_ra.f
UNIT_SRC  := dv/model/hb_ref_pkg.sv dv/unit/hb_unit_if.sv dv/unit/hb_unit_pkg.sv \
             dv/unit/tb_fc_ra.sv dv/sva/hb_fc_checker.sv dv/sva/hb_ra_checker.sv
UNIT_DEPS := $(UNIT_SRC) $(wildcard dv/unit/*.svh) rtl/hb_fc.f rtl/hb_ra.f \
             $(wildcard rtl/fc/*.v rtl/ra/*.v rtl/include/*.vh)

# ------------------------------------------------------------------ run list
# Each run is test:seed:patterns and goes to both builds. The repair rate is
# measured in March C- order and, for comparison, in one row-fast pass.
UNIT_RUNS := compare:1:2000 \
             compare:2:2000 \
             compare:3:2000 \
             shared:1:1 \
             rate/uniform/march:1:10000 \
             rate/clustered/march:1:10000 \
             rate/uniform/pass:1:10000 \
             rate/clustered/pass:1:10000

# -------------------------------------------------------------------- builds
# A failed build leaves no binary, so every run of that build fails.
build/unit_large/Vtb_fc_ra: $(UNIT_DEPS)
	@mkdir -p build/unit_large
	@rm -f $@
	@echo "unit: building build/unit_large"
	@$(UNIT_VERILATOR) $(UNIT_FLAGS) $(COVERAGE_FLAGS) -Mdir build/unit_large $(UNIT_RTL) $(UNIT_SRC) \
	    > build/unit_large/build.log 2>&1 || { grep -E '%Error' build/unit_large/build.log | head -20; exit 1; }

build/unit_small/Vtb_fc_ra: $(UNIT_DEPS)
	@mkdir -p build/unit_small
	@rm -f $@
	@echo "unit: building build/unit_small"
	@$(UNIT_VERILATOR) $(UNIT_FLAGS) $(COVERAGE_FLAGS) -Mdir build/unit_small +define+HB_UNIT_SMALL $(UNIT_RTL) $(UNIT_SRC) \
	    > build/unit_small/build.log 2>&1 || { grep -E '%Error' build/unit_small/build.log | head -20; exit 1; }

.PHONY: unit-build unit-test
unit-build: build/unit_large/Vtb_fc_ra build/unit_small/Vtb_fc_ra

unit-test:
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) unit-build
	scripts/run_unit.sh $(UNIT_RUNS)
