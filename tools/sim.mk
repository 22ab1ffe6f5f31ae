# =============================================================================
# sim.mk : cocotb top-level tests on Poppy
# =============================================================================

POPPY         ?= poppy
POPPY_BUILD   ?= $(BUILD)/dv/sim-top
POPPY_SEED    ?= 1
POPPY_MODULES ?= test_dl_bringup test_dl_linkdown test_dl_traffic

# One run per test module, from the repository root so that the file list
# resolves. cocotb exits 0 on a failed test, so each results file is read
# afterwards and a failed or missing one fails the target.
.PHONY: sim-top
sim-top:
	@command -v $(POPPY) >/dev/null || { echo "sim-top: $(POPPY) not found"; exit 1; }
	@mkdir -p $(POPPY_BUILD)
	@status=0; \
	for module in $(POPPY_MODULES); do \
	  rm -f $(POPPY_BUILD)/$$module.xml; \
	  COCOTB_TEST_MODULES=$$module \
	  COCOTB_TOPLEVEL=$(TOP) \
	  COCOTB_RESULTS_FILE=$(CURDIR)/$(POPPY_BUILD)/$$module.xml \
	  COCOTB_RANDOM_SEED=$(POPPY_SEED) \
	  PYGPI_PYTHON_BIN=$$($(PYTHON) -c 'import sys; print(sys.executable)') \
	  GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	  PYTHONPATH=$(CURDIR)/dv/env:$(CURDIR)/dv/model:$(CURDIR)/dv/tests/top:$$PYTHONPATH \
	  $(POPPY) sim -f $(FILELIST) --top $(TOP) --seed $(POPPY_SEED) \
	    --timescale 1ns/1ps -initreg random:$(POPPY_SEED) \
	    -vpi $$(cocotb-config --lib-name-path vpi icarus) \
	    > $(POPPY_BUILD)/$$module.log 2>&1; \
	  $(PYTHON) dv/tests/results.py $(POPPY_BUILD)/$$module.xml || status=1; \
	done; \
	exit $$status

# Random simulation of the formal harnesses, whose properties are also
# concurrent assertions. Poppy exits 1 on a failed assertion or $fatal, and
# each run must also print its harness summary line.
FORMAL_SIM_SEEDS   ?= 1 2
FORMAL_SIM_HARNESS ?= credit replay ctm tracker posted
FORMAL_SIM_BUILD   ?= $(BUILD)/formal/poppy

.PHONY: formal-sim-tool
formal-sim-tool:
	@command -v $(POPPY) >/dev/null || { echo "formal-sim-tool: $(POPPY) not found"; exit 1; }
	@mkdir -p $(FORMAL_SIM_BUILD)
	@status=0; \
	for harness in $(FORMAL_SIM_HARNESS); do \
	  for seed in $(FORMAL_SIM_SEEDS); do \
	    log=$(FORMAL_SIM_BUILD)/$$harness.seed$$seed.log; \
	    $(POPPY) sim -f dv/formal/$${harness}_sim.f --top frp_formal_$${harness}_tb --seed $$seed > $$log 2>&1; \
	    rc=$$?; \
	    summary=$$(grep -E '^[a-z]+ harness: [0-9]+ cycles' $$log); \
	    if [ $$rc -ne 0 ] || [ -z "$$summary" ]; then \
	      echo "formal-sim-tool $$harness seed $$seed: FAIL, see $$log"; status=1; \
	    else \
	      echo "formal-sim-tool $$harness seed $$seed: pass, $$summary"; \
	    fi; \
	  done; \
	done; \
	exit $$status
