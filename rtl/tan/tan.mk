# =============================================================================
# tan.mk : access network lint and elaboration targets
# =============================================================================

# Included from the Makefile, whose VERILATOR, SLANG, YOSYS, BUILD_DIR and
# ELAB_PASSES these recipes use.

TAN_FILELIST      := rtl/hb_tan.f
TAN_TEST_FILELIST := rtl/hb_tan_test.f
TAN_CHECKERS      := dv/tan/sva/hb_tan_hub_checker.sv

# ---------------------------------------------------------------- builds
# The test build carries the controllers, so it reads its own list.
TAN_BUILDS := hb_tan_test:$(TAN_TEST_FILELIST) \
              hb_tan_stress:$(TAN_FILELIST) \
              hb_tan_synth:$(TAN_FILELIST) \
              hb_tan_formal:rtl/hb_tan_formal.f

# Leaf 3 of the test build gets a 512-bit window, below its controller's
# 1,024 fuse bits, which the build must refuse.
TAN_SHORT_WINDOW := WIN_SIZE=128'h00000200_00000600_00000800_00000400

# Hub B of the test tree without leaf 1, so the ranges leave a gap.
TAN_RANGE_GAP := -GPORTS=2 "-GPORT_LOW=16'h0200" "-GPORT_HIGH=16'h0200" \
                 -GPARENT_LOW=0 -GPARENT_HIGH=2

.PHONY: tan-lint tan-elab

# ---------------------------------------------------------------- lint
tan-lint:
	@mkdir -p $(BUILD_DIR)/tan_lint
	@status=0; \
	for build in $(TAN_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "tan-lint: verilator $$top"; \
	  $(VERILATOR) --lint-only --quiet -Wall -Mdir $(BUILD_DIR)/tan_lint/$$top \
	    -f $$list --top-module $$top || status=1; \
	  echo "tan-lint: slang $$top"; \
	  $(SLANG) -q -Werror -f $$list --top $$top || status=1; \
	done; \
	echo "tan-lint: slang hb_tan_stress with checkers"; \
	$(SLANG) -q -Werror -f $(TAN_FILELIST) $(TAN_CHECKERS) --top hb_tan_stress || status=1; \
	echo "tan-lint: verilator hb_tan_stress with checkers"; \
	$(VERILATOR) --lint-only --quiet --assert -Wall -Mdir $(BUILD_DIR)/tan_lint/checkers \
	  -f $(TAN_FILELIST) $(TAN_CHECKERS) --top-module hb_tan_stress || status=1; \
	exit $$status

# ---------------------------------------------------------------- elab
# The refusals must come from the build checks, so each expected failure is
# only accepted when its log names the missing check module.
tan-elab:
	@mkdir -p $(BUILD_DIR)/tan_elab
	@status=0; \
	for build in $(TAN_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "tan-elab: yosys $$top"; \
	  log=$(BUILD_DIR)/tan_elab/$$top.log; \
	  $(YOSYS) -q -l $$log -p "read_slang -f $$list --top $$top; \
	    hierarchy -check -top $$top; $(ELAB_PASSES)" > /dev/null 2>&1 || { \
	    grep -E '^(ERROR|Warning)' $$log | head -20; status=1; }; \
	  if grep -qi 'latch inferred' $$log; then \
	    echo "tan-elab: latch inferred in $$top"; status=1; fi; \
	done; \
	dir=$(BUILD_DIR)/tan_elab; \
	echo "tan-elab: hb_tan_test with a short window must fail"; \
	$(VERILATOR) --lint-only --quiet -Wall -Mdir $$dir/short -f $(TAN_TEST_FILELIST) \
	  --top-module hb_tan_test "-G$(TAN_SHORT_WINDOW)" > $$dir/short_verilator.log 2>&1; \
	$(SLANG) -q -f $(TAN_TEST_FILELIST) --top hb_tan_test -G "$(TAN_SHORT_WINDOW)" \
	  > $$dir/short_slang.log 2>&1; \
	$(YOSYS) -q -l $$dir/short_yosys.log -p "read_slang -f $(TAN_TEST_FILELIST) \
	  --top hb_tan_test -G $(TAN_SHORT_WINDOW); hierarchy -check -top hb_tan_test" \
	  > /dev/null 2>&1; \
	for tool in verilator slang yosys; do \
	  if ! grep -q 'hb_tan_window_too_small' $$dir/short_$$tool.log; then \
	    echo "tan-elab: $$tool accepted a window below the controller's fuse bits"; \
	    status=1; fi; \
	done; \
	echo "tan-elab: hub ranges with a gap must fail"; \
	$(VERILATOR) --lint-only --quiet -Wall -Mdir $$dir/gap rtl/tan/top/hb_tan_range_check.v \
	  --top-module hb_tan_range_check $(TAN_RANGE_GAP) > $$dir/gap_verilator.log 2>&1; \
	if ! grep -q 'hb_tan_hub_ranges_do_not_tile' $$dir/gap_verilator.log; then \
	  echo "tan-elab: verilator accepted hub ranges with a gap"; status=1; fi; \
	exit $$status
