# =============================================================================
# Makefile : lint, test, elaboration and model targets
# =============================================================================

TOP       := frp_root_port
FILELIST  := rtl/frp_root_port.f
BUILD     := build
PYTHON    ?= python3
SHELL     := /bin/bash

.PHONY: all lint lint-verilator lint-slang test mutants elab model synth clean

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

# Deliberate test bugs of the units whose own tests pass, each on a copy
MUTANT_UNITS := $(shell grep -v '^\#' dv/mutants/enabled.txt)

mutants:
	$(PYTHON) dv/mutants/run.py $(addprefix --unit ,$(MUTANT_UNITS))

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
