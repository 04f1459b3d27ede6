# =============================================================================
# coverage.mk : RTL line and branch coverage over the test runs
# =============================================================================

# ------------------------------------------------------------------ settings
# Every top-level and unit bench binary is built with these flags, so the
# runs of make test leave the data that make coverage merges, covergroups
# included.
COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage.vlt

COVERAGE_DIR        := build/coverage
COVERAGE_TARGET     := 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_RUN_JOBS   ?= $(or $(TB_RUN_JOBS),$(shell nproc))

TB_BINARY_large   := build/tb_large/Vtb_large
TB_BINARY_small   := build/tb_small/Vtb_small
UNIT_BINARY_large := build/unit_large/Vtb_fc_ra
UNIT_BINARY_small := build/unit_small/Vtb_fc_ra

# A change of the flags rebuilds every binary. The record is rewritten only
# when its text changes, so its date marks the last change.
COVERAGE_RECORD := $(COVERAGE_DIR)/flags.txt
$(shell mkdir -p $(COVERAGE_DIR); \
  echo '$(COVERAGE_FLAGS)' | cmp -s - $(COVERAGE_RECORD) || echo '$(COVERAGE_FLAGS)' > $(COVERAGE_RECORD))

$(TB_BINARY_large) $(TB_BINARY_small) $(UNIT_BINARY_large) $(UNIT_BINARY_small): \
    $(COVERAGE_RECORD) dv/coverage.vlt

# ------------------------------------------------------------ network bench
# The network stress bench keeps its own runs and known failures.
ifndef TAN_TESTS_INCLUDED
include dv/tan/tan_tests.mk
endif

TAN_BINARY := $(TAN_BUILD)/stress/Vtb_tan_stress
TAN_KNOWN  := dv/tan/known_failures.txt

$(TAN_BINARY): $(COVERAGE_RECORD)

# ------------------------------------------------------------------ run data
# One data file per run, named after the run. run_tests.sh and run_unit.sh
# write the same files, so a run of make test is reused while its data file
# is newer than its binary.
tb_coverage_file   = build/tb_$(1)/coverage/$(subst :,_,$(2)).dat
unit_coverage_file = build/unit_$(1)/coverage/$(subst /,_,$(subst :,_,$(2))).dat

COVERAGE_TB_DATA   := $(foreach build,large small,$(foreach run,$(HB_TESTS),$(call tb_coverage_file,$(build),$(run))))
COVERAGE_UNIT_DATA := $(foreach build,large small,$(foreach run,$(UNIT_RUNS),$(call unit_coverage_file,$(build),$(run))))

tan_coverage_file = $(TAN_BUILD)/coverage/$(subst :,_,$(1)).dat
COVERAGE_TAN_DATA := $(foreach run,$(TAN_TESTS),$(call tan_coverage_file,$(run)))

# A run that ends without writing its data leaves no file, and the report
# fails on it, so the recipe itself ignores the exit status.
define tb_coverage_rule
$(call tb_coverage_file,$(1),$(2)): $(TB_BINARY_$(1))
	@mkdir -p build/tb_$(1)/coverage build/tb_$(1)/logs
	@rm -f $$@
	@echo "coverage: run $(1)/$(2)"
	-@$(TB_BINARY_$(1)) +TEST=$(word 1,$(subst :, ,$(2))) +SEED=$(word 2,$(subst :, ,$(2))) \
	    +verilator+seed+$(word 2,$(subst :, ,$(2))) +verilator+rand+reset+2 \
	    +verilator+coverage+file+$$@ > build/tb_$(1)/logs/$(subst :,_,$(2)).log 2>&1
endef

define unit_coverage_rule
$(call unit_coverage_file,$(1),$(2)): $(UNIT_BINARY_$(1))
	@mkdir -p build/unit_$(1)/coverage build/unit_$(1)/logs
	@rm -f $$@
	@echo "coverage: run unit $(1)/$(2)"
	-@$(UNIT_BINARY_$(1)) +TEST=$(firstword $(subst /, ,$(word 1,$(subst :, ,$(2))))) \
	    $(if $(findstring /,$(2)),+DIST=$(lastword $(subst /, ,$(word 1,$(subst :, ,$(2)))))) \
	    +SEED=$(word 2,$(subst :, ,$(2))) +PATTERNS=$(word 3,$(subst :, ,$(2))) \
	    +verilator+seed+$(word 2,$(subst :, ,$(2))) +verilator+rand+reset+2 \
	    +verilator+coverage+file+$$@ \
	    > build/unit_$(1)/logs/$(subst /,_,$(word 1,$(subst :, ,$(2))))_$(word 2,$(subst :, ,$(2))).log 2>&1
endef

define tan_coverage_rule
$(call tan_coverage_file,$(1)): $(TAN_BINARY)
	@mkdir -p $(TAN_BUILD)/coverage $(TAN_BUILD)/logs
	@rm -f $$@
	@echo "coverage: run tan/$(1)"
	-@$(TAN_BINARY) +TEST=$(word 1,$(subst :, ,$(1))) +SEED=$(word 2,$(subst :, ,$(1))) \
	    +verilator+seed+$(word 2,$(subst :, ,$(1))) +verilator+rand+reset+2 \
	    +verilator+coverage+file+$$@ \
	    > $(TAN_BUILD)/logs/stress_$(subst :,_,$(1)).log 2>&1
endef

$(foreach build,large small,$(foreach run,$(sort $(HB_TESTS)),$(eval $(call tb_coverage_rule,$(build),$(run)))))
$(foreach build,large small,$(foreach run,$(sort $(UNIT_RUNS)),$(eval $(call unit_coverage_rule,$(build),$(run)))))
$(foreach run,$(sort $(TAN_TESTS)),$(eval $(call tan_coverage_rule,$(run))))

.PHONY: coverage coverage-data coverage-tan-data
coverage-data: $(COVERAGE_TB_DATA) $(COVERAGE_UNIT_DATA)
coverage-tan-data: $(COVERAGE_TAN_DATA)

# ------------------------------------------------------------------ report
# The report takes each data file with its binary and fails on a missing or
# stale one. Runs named in dv/known_failures.txt, or for the network bench in
# dv/tan/known_failures.txt, are reported without data. A failed network
# build leaves the controller runs to go on.
coverage:
	@start=$$(date +%s); data=; \
	if $(MAKE) --no-print-directory tb-build unit-build > $(COVERAGE_DIR)/build.log 2>&1; then \
	  data=coverage-data; \
	else \
	  echo "coverage: a build failed, see $(COVERAGE_DIR)/build.log"; \
	fi; \
	if $(MAKE) --no-print-directory $(TAN_BINARY) > $(COVERAGE_DIR)/build_tan.log 2>&1; then \
	  data="$$data coverage-tan-data"; \
	else \
	  echo "coverage: the network build failed, see $(COVERAGE_DIR)/build_tan.log"; \
	fi; \
	if [ -n "$$data" ]; then \
	  $(MAKE) --no-print-directory -k -j $(COVERAGE_RUN_JOBS) $$data; \
	fi; \
	printf '%s\n' $(foreach build,large small,$(foreach run,$(HB_TESTS),\
	  "$(build)/$(run) $(TB_BINARY_$(build)) $(call tb_coverage_file,$(build),$(run))")) \
	  $(foreach build,large small,$(foreach run,$(UNIT_RUNS),\
	  "unit_$(build)/$(run) $(UNIT_BINARY_$(build)) $(call unit_coverage_file,$(build),$(run))")) \
	  $(foreach run,$(TAN_TESTS),\
	  "stress/$(run) $(TAN_BINARY) $(call tan_coverage_file,$(run)) $(TAN_KNOWN)") \
	  > $(COVERAGE_DIR)/runs.txt; \
	scripts/coverage_report.py --runs $(COVERAGE_DIR)/runs.txt --since $$start \
	  --exclusions $(COVERAGE_EXCLUSIONS) --known dv/known_failures.txt \
	  --target $(COVERAGE_TARGET) --flags '$(COVERAGE_FLAGS)' --out $(COVERAGE_DIR); \
	status=$$?; \
	scripts/cover_report.py --holes build/tb_large/coverage build/tb_small/coverage || status=1; \
	scripts/cover_report.py --holes $$(for file in $(COVERAGE_TAN_DATA); do \
	  [ -f $$file ] && echo tan=$$file; done) || status=1; \
	exit $$status
