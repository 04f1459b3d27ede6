# =============================================================================
# Makefile : lint, elaboration and test targets
# =============================================================================

SHELL := /bin/bash

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

BUILD_DIR := build
FILELIST  := rtl/hb_bisr.f

# ---------------------------------------------------------------- builds
SHIPPED := hb_bisr_large hb_bisr_small
CHECKED := $(SHIPPED) hb_bisr_net hb_bisr_formal

# Yosys's abc stalls on a long TMPDIR.
export TMPDIR := /tmp

.PHONY: all lint elab test coverage mutants formal model synth pnr gate clean
all: lint elab test

# ---------------------------------------------------------------- lint
lint:
	@mkdir -p $(BUILD_DIR)/lint
	@status=0; \
	for top in $(CHECKED); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR) --lint-only --quiet -Wall -Mdir $(BUILD_DIR)/lint/$$top \
	    -f $(FILELIST) --top-module $$top || status=1; \
	  echo "lint: slang $$top"; \
	  $(SLANG) -q -Werror -f $(FILELIST) --top $$top || status=1; \
	done; \
	$(MAKE) --no-print-directory tan-lint || status=1; \
	$(MAKE) --no-print-directory scr-lint || status=1; \
	exit $$status

# ---------------------------------------------------------------- elab
# Latches come out of read_slang as cells, not as a log line, so they are
# found by selection.
ELAB_PASSES := proc; flatten; opt_clean; \
	select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	check -assert

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@status=0; \
	for top in $(CHECKED); do \
	  echo "elab: yosys $$top"; \
	  log=$(BUILD_DIR)/elab/$$top.log; \
	  $(YOSYS) -q -l $$log -p "read_slang -f $(FILELIST) --top $$top; \
	    hierarchy -check -top $$top; $(ELAB_PASSES)" > /dev/null 2>&1 || { \
	    grep -E '^(ERROR|Warning)' $$log | head -20; status=1; }; \
	  if grep -qi 'latch inferred' $$log; then \
	    echo "elab: latch inferred in $$top"; status=1; fi; \
	done; \
	$(MAKE) --no-print-directory tan-elab || status=1; \
	$(MAKE) --no-print-directory scr-elab || status=1; \
	exit $$status

# Access network builds, checked by the same tools (rtl/tan/tan.mk).
include rtl/tan/tan.mk

# Scrub engine builds, checked by the same tools (rtl/scr/scr.mk).
include rtl/scr/scr.mk

# ---------------------------------------------------------------- test
# Top-level tests (dv/tests.mk), the collector and analyzer unit bench
# (dv/unit.mk), the network stress bench (dv/tan/tan_tests.mk), the
# network test build with four controllers (dv/tan/sys/tan_sys.mk), the scrub
# engine bench (dv/scr/scr_tests.mk) and the engine's system build bench with
# the chain multiplexer bench (dv/scr/sys/scr_sys.mk). Each always runs and
# prints its own count line.
include dv/tests.mk
include dv/unit.mk
include dv/tan/tan_tests.mk
include dv/tan/sys/tan_sys.mk
include dv/scr/scr_tests.mk
include dv/scr/sys/scr_sys.mk

test:
	@status=0; \
	$(MAKE) --no-print-directory tb-test || status=1; \
	$(MAKE) --no-print-directory unit-test || status=1; \
	$(MAKE) --no-print-directory tan-test || status=1; \
	$(MAKE) --no-print-directory tan-sys-test || status=1; \
	$(MAKE) --no-print-directory scr-test || status=1; \
	$(MAKE) --no-print-directory scr-sys-test || status=1; \
	exit $$status

# ---------------------------------------------------------------- coverage
# RTL line and branch coverage per unit over the runs of make test, whose
# instrumented binaries and data files it reuses while they are current
# (dv/coverage.mk).
include dv/coverage.mk

# ---------------------------------------------------------------- mutants
# Deliberate one-line faults from dv/mutants.tsv, each built and run on a copy
# under build/mutants.
mutants:
	@scripts/mutants.py run

# ---------------------------------------------------------------- formal
# SymbiYosys unit proofs on the formal build, one line per proof.
formal:
	@dv/formal/run_formal.sh

# ---------------------------------------------------------------- model
# Murphi models of the access network's link protocol and of the scrub
# engine's coherence (outside CI).
include dv/protocol/model.mk

# ---------------------------------------------------------------- synth
# OpenROAD flow synthesis of the large build, slow-corner timing before
# placement, cells per unit and the collector storage check.
synth:
	@syn/run_synth.sh

# ---------------------------------------------------------------- pnr
# Stock OpenROAD flow from the same configuration through routing, then the
# sign-off figures at both corners (outside CI, about an hour).
pnr:
	@syn/run_pnr.sh

# ---------------------------------------------------------------- gate
# The netlist of make synth from X in Icarus, and one top-level test on it
# in Verilator (outside CI).
gate:
	@syn/run_gate.sh

# ---------------------------------------------------------------- network
# synth-tan, pnr-tan and gate-tan for the network's synthesis build.
include syn/tan.mk

# ---------------------------------------------------------------- clean
clean:
	rm -rf $(BUILD_DIR) obj_dir
