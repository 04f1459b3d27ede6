# =============================================================================
# tan.mk : network synthesis, layout and gate-level targets
# =============================================================================

.PHONY: synth-tan pnr-tan gate-tan

# ---------------------------------------------------------------- synth-tan
# Flow synthesis of hb_tan_synth, cells per unit against the budgets and
# slow-corner slack before placement.
synth-tan:
	@syn/run_tan_synth.sh

# ---------------------------------------------------------------- pnr-tan
# Stock flow through routing and the sign-off figures at both corners
# (outside CI, NUM_CORES defaults to 4).
pnr-tan:
	@syn/run_tan_pnr.sh

# ---------------------------------------------------------------- gate-tan
# The netlist of synth-tan from X in Icarus, and one network test on the
# netlist in Verilator (outside CI).
gate-tan:
	@syn/run_tan_gate.sh
