# =============================================================================
# model.mk : Murphi protocol model checks
# =============================================================================

PROTOCOL_RUMUR ?= rumur
PROTOCOL_CC    ?= cc
PROTOCOL_BUILD ?= build/protocol

.PHONY: model
model:
	@RUMUR=$(PROTOCOL_RUMUR) CC=$(PROTOCOL_CC) dv/protocol/run_models.sh $(PROTOCOL_BUILD)
