# =============================================================================
# Makefile : lint, test, elaboration and model targets
# =============================================================================

TOP       := frp_root_port
FILELIST  := rtl/frp_root_port.f
BUILD     := build
PYTHON    ?= python3
SHELL     := /bin/bash

include rtl/top/sizes.mk

.PHONY: all lint lint-verilator lint-slang test mutants elab model synth clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

# Both builds, full size and reduced
lint:
	$(MAKE) --no-print-directory lint-verilator lint-slang SIZE=full
	$(MAKE) --no-print-directory lint-verilator lint-slang SIZE=reduced

lint-verilator:
	verilator --lint-only -Wall lint/waivers.vlt -f $(FILELIST) --top-module $(TOP) $(addprefix -G,$(TOP_PARAMS))

lint-slang:
	slang --top $(TOP) -f $(FILELIST) --error-limit 50 $(addprefix -G ,$(TOP_PARAMS))

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# One run of the whole suite, built with coverage counters, on as many
# workers as the machine has cores. The coverage target reads its data.
JOBS ?= $(shell nproc)
TEST_ENV := FRP_BUILD_DIR=$(BUILD)/coverage/verilator FRP_COVERAGE_DIR=$(BUILD)/coverage/data

test:
	rm -rf $(BUILD)/coverage/data $(BUILD)/coverage/results
	$(TEST_ENV) $(PYTHON) -m pytest dv/tests -q -p no:cacheprovider -n $(JOBS) --durations=15

# Deliberate test bugs on copies of the RTL, the top-level rows on one
# shared build. Only the units in enabled.txt gate.
MUTANT_UNITS := $(shell grep -v '^\#' dv/mutants/enabled.txt)
MUTANT_JOBS  ?= $(JOBS)

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) $(addprefix --unit ,$(MUTANT_UNITS))

# -----------------------------------------------------------------------------
# Tool-specific targets (elab, synth, simulator runs)
# -----------------------------------------------------------------------------

include tools/tools.mk
include tools/sim.mk

# -----------------------------------------------------------------------------
# Protocol models (outside CI), coverage and proofs
# -----------------------------------------------------------------------------

include dv/murphi/model.mk
include dv/coverage.mk
include dv/formal/formal.mk

clean:
	rm -rf $(BUILD)
