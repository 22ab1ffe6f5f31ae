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

# -----------------------------------------------------------------------------
# Netlist simulation of the whole design, outside CI
# -----------------------------------------------------------------------------

# Netlists with the platform's cell models and the macro models, started from
# unknown values. GLS_GATES names the units taken from their routed netlists
# (make pnr-unit), with the rest of the design in RTL; left empty, the whole
# netlist of make synth is run. The reset test comes first, then one
# top-level test; both must be in the results and pass.
GLS_DIR     ?= $(BUILD)/gls
GLS_NETLIST ?= $(BUILD)/syn/full/$(TOP).v
GLS_GATES   ?= link_ctrl dl_rx tlp_check regs msg
GLS_MODULES ?= test_gls_reset,test_dl_bringup
GLS_TESTS   ?= reset_outputs_known bringup_initfc_exchange
GLS_THREADS ?= 4
GLS_CELLS    = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v)) $(ASAP7_DIR)/verilog/stdcell/empty.v
GLS_ROUTED   = $(foreach unit,$(GLS_GATES),$(PNR_DIR)/$(unit)/results/asap7/frp_$(unit)/base/6_final.v)
GLS_SOURCES  = $(if $(strip $(GLS_GATES)),-f $(GLS_DIR)/rtl.f $(GLS_ROUTED),$(GLS_NETLIST))

.PHONY: gls
gls:
	@command -v $(POPPY) >/dev/null || { echo "gls: $(POPPY) not found"; exit 1; }
	@for file in $(if $(strip $(GLS_GATES)),$(GLS_ROUTED),$(GLS_NETLIST)); do \
	  test -r $$file || { echo "gls: $$file is missing, run make synth or make pnr-unit first"; exit 1; }; \
	done
	@test -n "$(filter %RVT_TT_201020.v,$(GLS_CELLS))" || { echo "gls: no cell models under $(ASAP7_DIR)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@rm -f $(GLS_DIR)/results.xml
	@grep -v $(foreach unit,$(GLS_GATES),-e '^-F rtl/$(unit)/') -e '^$$' $(FILELIST) > $(GLS_DIR)/rtl.f
	@filter=$$(echo $(GLS_TESTS) | tr ' ' '|'); \
	COCOTB_TEST_MODULES=$(GLS_MODULES) \
	COCOTB_TEST_FILTER="($$filter)$$" \
	COCOTB_TOPLEVEL=$(TOP) \
	COCOTB_RESULTS_FILE=$(CURDIR)/$(GLS_DIR)/results.xml \
	COCOTB_RANDOM_SEED=$(POPPY_SEED) \
	PYGPI_PYTHON_BIN=$$($(PYTHON) -c 'import sys; print(sys.executable)') \
	GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	PYTHONPATH=$(CURDIR)/syn/gls:$(CURDIR)/dv/env:$(CURDIR)/dv/model:$(CURDIR)/dv/tests/top:$$PYTHONPATH \
	  env time -f "elapsed_s %e max_rss_kb %M" -o $(GLS_DIR)/time.txt \
	  $(POPPY) sim $(GLS_SOURCES) syn/gls/frp_macro_models.v $(GLS_CELLS) \
	    --top $(TOP) --seed $(POPPY_SEED) --timescale 1ns/1ps -nospecify \
	    --build-threads $(GLS_THREADS) \
	    -vpi $$(cocotb-config --lib-name-path vpi icarus) \
	    > $(GLS_DIR)/sim.log 2>&1; \
	status=$$?; \
	echo "gls: simulator exit $$status, $$(tail -1 $(GLS_DIR)/time.txt 2>/dev/null)"; \
	echo "exit $$status" > $(GLS_DIR)/status.txt
	$(PYTHON) dv/tests/results.py $(GLS_DIR)/results.xml
	@for test in $(GLS_TESTS); do \
	  grep -q "name=\"$$test\"" $(GLS_DIR)/results.xml || { echo "gls: $$test did not run"; exit 1; }; \
	done
	@# An assertion of the RTL part that fails ends the simulator with exit 1
	@grep -q '^exit 0$$' $(GLS_DIR)/status.txt || { grep '^ERROR' $(GLS_DIR)/sim.log | sort | uniq -c | head; exit 1; }
