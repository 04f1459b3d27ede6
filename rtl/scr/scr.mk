# =============================================================================
# scr.mk : scrub engine lint and elaboration targets
# =============================================================================

# Included from the Makefile, whose VERILATOR, SLANG, YOSYS, BUILD_DIR and
# ELAB_PASSES these recipes use.

SCR_FILELIST        := rtl/hb_scr.f
SCR_SYSTEM_FILELIST := rtl/hb_scrub_system.f
SCR_CHECKERS        := $(sort $(wildcard dv/scr/sva/*.sv))

# ---------------------------------------------------------------- builds
# The system build carries the controller, so it reads its own list.
SCR_BUILDS := hb_scrub_large:$(SCR_FILELIST) \
              hb_scrub_small:$(SCR_FILELIST) \
              hb_scrub_formal:$(SCR_FILELIST) \
              hb_scrub_system:$(SCR_SYSTEM_FILELIST)

.PHONY: scr-lint scr-elab

# ---------------------------------------------------------------- lint
scr-lint:
	@mkdir -p $(BUILD_DIR)/scr_lint
	@status=0; \
	for build in $(SCR_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "scr-lint: verilator $$top"; \
	  $(VERILATOR) --lint-only --quiet -Wall -Mdir $(BUILD_DIR)/scr_lint/$$top \
	    -f $$list --top-module $$top || status=1; \
	  echo "scr-lint: slang $$top"; \
	  $(SLANG) -q -Werror -f $$list --top $$top || status=1; \
	done; \
	for top in hb_scrub_large hb_scrub_formal; do \
	  echo "scr-lint: slang $$top with checkers"; \
	  $(SLANG) -q -Werror -f $(SCR_FILELIST) $(SCR_CHECKERS) --top $$top || status=1; \
	  echo "scr-lint: verilator $$top with checkers"; \
	  $(VERILATOR) --lint-only --quiet --assert -Wall -Mdir $(BUILD_DIR)/scr_lint/checkers_$$top \
	    -f $(SCR_FILELIST) $(SCR_CHECKERS) --top-module $$top || status=1; \
	done; \
	exit $$status

# ---------------------------------------------------------------- elab
scr-elab:
	@mkdir -p $(BUILD_DIR)/scr_elab
	@status=0; \
	for build in $(SCR_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "scr-elab: yosys $$top"; \
	  log=$(BUILD_DIR)/scr_elab/$$top.log; \
	  $(YOSYS) -q -l $$log -p "read_slang -f $$list --top $$top; \
	    hierarchy -check -top $$top; $(ELAB_PASSES)" > /dev/null 2>&1 || { \
	    grep -E '^(ERROR|Warning)' $$log | head -20; status=1; }; \
	  if grep -qi 'latch inferred' $$log; then \
	    echo "scr-elab: latch inferred in $$top"; status=1; fi; \
	done; \
	exit $$status
