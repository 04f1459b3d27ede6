# =============================================================================
# tests.mk : top-level testbench builds and the test target
# =============================================================================

TB_VERILATOR ?= verilator
TB_JOBS      ?= 4

# Every register without a reset starts from its own random value, drawn
# from the run's +verilator+seed.
TB_RANDOM := --x-assign unique --x-initial unique

TB_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(TB_RANDOM) \
            -Irtl/include -Idv/tb -Idv/tests -Idv/model -j $(TB_JOBS)

# The covergroups of dv/tb are part of every build, so make coverage reads
# them from the data files of make test.
TB_FLAGS += +define+HB_COVER

TB_MODEL  := dv/model/hb_ref_pkg.sv
TB_COMMON := dv/tb/hb_tb_if.sv dv/tb/hb_tb_pkg.sv dv/tests/hb_tests_pkg.sv \
             dv/tb/hb_sram_macro.sv dv/tb/hb_fuse_array.sv dv/tb/hb_fuse_leaf.sv
TB_SVA    := $(wildcard dv/sva/*.sv)
TB_RTL    := $(wildcard rtl/*.f rtl/*/*.v rtl/include/*.vh)
TB_DEPS   := $(TB_RTL) $(TB_MODEL) $(TB_SVA) \
             $(wildcard dv/tb/*) $(filter-out dv/tests/ref_selftest.sv,$(wildcard dv/tests/*.sv dv/tests/*.svh))

# ------------------------------------------------------------------ test list
# Each run is test:seed and goes to the large and the small build.
HB_TESTS := registers:1 \
            fault_free:1 \
            stuck_at:1 \
            stuck_at:2 \
            transition:1 \
            coupling:1 \
            row_fail:1 \
            col_fail:1 \
            spare_faults:1 \
            fuse_reload:1 \
            spares_used:1 \
            abort:1 \
            reset_busy:1 \
            reset_busy:2 \
            test_only:1 \
            fuse_abort:1 \
            largest:1 \
            largest:2 \
            random:11 \
            random:12 \
            random:13 \
            random:14 \
            random:15 \
            random:16 \
            random:17 \
            random:18 \
            random:19 \
            random:20 \
            random:21 \
            random:22 \
            random:119

# Further runs, one list per test area. The net build, the small one behind
# a network leaf, runs its own list only.
HB_NET_LIST  := dv/tests/net.runs
HB_TESTS     += $(foreach list,$(sort $(filter-out $(HB_NET_LIST),$(wildcard dv/tests/*.runs))),$(shell sed -e 's/\#.*//' $(list)))
HB_NET_TESTS := $(shell sed -e 's/\#.*//' $(HB_NET_LIST))

# -------------------------------------------------------------------- builds
# Each build removes its old binary first, so a failed build leaves none to
# run and every test of that build fails.
build/tb_large/Vtb_large: $(TB_DEPS)
	@mkdir -p build/tb_large
	@rm -f $@
	$(TB_VERILATOR) $(TB_FLAGS) $(COVERAGE_FLAGS) --top-module tb_large -Mdir build/tb_large \
	    -f rtl/hb_bisr.f $(TB_MODEL) $(TB_COMMON) dv/tb/tb_large.sv $(TB_SVA)

build/tb_small/Vtb_small: $(TB_DEPS)
	@mkdir -p build/tb_small
	@rm -f $@
	$(TB_VERILATOR) $(TB_FLAGS) $(COVERAGE_FLAGS) --top-module tb_small -Mdir build/tb_small \
	    -f rtl/hb_bisr.f $(TB_MODEL) $(TB_COMMON) dv/tb/tb_small.sv $(TB_SVA)

build/tb_net/Vtb_net: $(TB_DEPS)
	@mkdir -p build/tb_net
	@rm -f $@
	$(TB_VERILATOR) $(TB_FLAGS) $(COVERAGE_FLAGS) --top-module tb_net -Mdir build/tb_net \
	    -f rtl/hb_bisr.f $(TB_MODEL) $(TB_COMMON) dv/tb/tb_net.sv $(TB_SVA)

build/tb_large/ref/Vref_selftest: $(TB_MODEL) dv/tests/ref_selftest.sv
	@mkdir -p build/tb_large/ref
	@rm -f $@
	$(TB_VERILATOR) $(TB_FLAGS) --top-module ref_selftest -Mdir build/tb_large/ref \
	    $(TB_MODEL) dv/tests/ref_selftest.sv

.PHONY: tb-test tb-build tb-list tb-net-list
tb-build: build/tb_large/Vtb_large build/tb_small/Vtb_small build/tb_net/Vtb_net \
          build/tb_large/ref/Vref_selftest

# A failed build still runs the script, which reports every missing binary
# as a failed test.
tb-test:
	-$(MAKE) --no-print-directory tb-build
	scripts/run_tests.sh $(HB_TESTS) --net $(HB_NET_TESTS)

tb-list:
	@echo $(HB_TESTS)

tb-net-list:
	@echo $(HB_NET_TESTS)
