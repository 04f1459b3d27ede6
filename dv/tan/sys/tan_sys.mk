# =============================================================================
# tan_sys.mk : test build sessions through the access network
# =============================================================================

TAN_SYS_MK        := $(lastword $(MAKEFILE_LIST))
TAN_SYS_VERILATOR ?= verilator
TAN_SYS_DIR  := build/tan_sys
TAN_SYS_BIN  := $(TAN_SYS_DIR)/Vtb_tan_test
TAN_SYS_RUNS := $(shell sed -e 's/\#.*//' dv/tan/sys/tan_sys.runs)

# The test build's list names the network units, the build top and the
# controller build behind each leaf.
TAN_SYS_RTL ?= -f rtl/hb_tan_test.f

TAN_SYS_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique -j 2 \
                 -Irtl/include -Idv/tb -Idv/model -Idv/tan/tb -Idv/tan/model -Idv/tan/sys

TAN_SYS_SRC := dv/model/hb_ref_pkg.sv dv/tb/hb_tb_if.sv dv/tb/hb_tb_pkg.sv \
               dv/tan/tb/hb_tan_tb_pkg.sv dv/tan/model/hb_tan_ref_pkg.sv \
               dv/tan/sys/hb_tan_probe_pkg.sv dv/tan/tb/hb_tan_host_if.sv \
               dv/tan/sys/hb_tan_sys_if.sv dv/tan/sys/hb_tan_sys_pkg.sv \
               dv/tb/hb_sram_macro.sv dv/tan/tb/hb_tan_fuse_box.sv \
               dv/tan/sys/hb_tan_leaf_probe.sv dv/tan/sys/tb_tan_test.sv
TAN_SYS_SVA := $(wildcard dv/sva/*.sv dv/tan/sva/*.sv)
TAN_SYS_DEPS := $(wildcard rtl/*.f rtl/*/*.v rtl/tan/*/*.v rtl/include/*.vh dv/tb/* dv/model/* \
                  dv/tan/tb/* dv/tan/model/* dv/tan/sys/*) $(TAN_SYS_SVA)

.PHONY: tan-sys-test tan-sys-build

# A failed build leaves no binary, so every run fails.
$(TAN_SYS_BIN): $(TAN_SYS_DEPS)
	@mkdir -p $(TAN_SYS_DIR)
	@rm -f $@
	@$(TAN_SYS_VERILATOR) $(TAN_SYS_FLAGS) --top-module tb_tan_test -Mdir $(TAN_SYS_DIR) \
	    $(TAN_SYS_RTL) $(TAN_SYS_SRC) $(TAN_SYS_SVA) > $(TAN_SYS_DIR)/build.log 2>&1 || \
	    { tail -20 $(TAN_SYS_DIR)/build.log; true; }

tan-sys-build: $(TAN_SYS_BIN)

tan-sys-test:
	-@$(MAKE) --no-print-directory -s -f $(TAN_SYS_MK) tan-sys-build
	@dv/tan/sys/run_sys.sh $(TAN_SYS_RUNS)
