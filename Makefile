# =============================================================================
# Makefile : lint, test, elaboration and model targets
# =============================================================================

TOP       := frp_root_port
FILELIST  := rtl/frp_root_port.f
BUILD     := build
PYTHON    ?= python3
SHELL     := /bin/bash

.PHONY: all lint lint-verilator lint-slang test elab model synth clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall lint/waivers.vlt -f $(FILELIST) --top-module $(TOP)

lint-slang:
	slang --top $(TOP) -f $(FILELIST) --error-limit 50

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

test:
	$(PYTHON) -m pytest dv/tests -q -p no:cacheprovider

# -----------------------------------------------------------------------------
# Tool-specific targets (elab, synth, simulator runs)
# -----------------------------------------------------------------------------

include tools/tools.mk
include tools/sim.mk

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------

include dv/murphi/model.mk
include dv/coverage.mk
include dv/formal/formal.mk

clean:
	rm -rf $(BUILD)
