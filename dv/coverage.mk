# =============================================================================
# coverage.mk : line and branch coverage of the top-level tests
# =============================================================================

BUILD           ?= build
PYTHON          ?= python3
COVERAGE_DIR    := $(BUILD)/coverage
COVERAGE_TESTS  ?= dv/tests/test_top.py
# The run of the throughput target under errors is left out. It takes two
# minutes, a fifth of the suite, and keeps the whole target under 15 minutes.
COVERAGE_SELECT ?= not throughput_under_errors

.PHONY: coverage

# The suite runs on its own build with line and user coverage counters, one
# data file per test. Test failures are left to the test target, so the
# pytest status is only printed here. The summary fails when no data, an
# unreadable data file or an empty unit is found, and lists every test that
# stopped before writing its data.
coverage:
	rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/results $(COVERAGE_DIR)/annotated
	rm -f $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/summary.txt
	@status=0; \
	FRP_BUILD_DIR=$(COVERAGE_DIR)/verilator FRP_COVERAGE_DIR=$(COVERAGE_DIR)/data \
	  $(PYTHON) -m pytest $(COVERAGE_TESTS) -q -p no:cacheprovider \
	  $(if $(COVERAGE_SELECT),-k "$(COVERAGE_SELECT)") || status=$$?; \
	echo "coverage: pytest exit status $$status"
	@ls $(COVERAGE_DIR)/data/*.dat >/dev/null 2>&1 || \
	  { echo "coverage: no coverage data was written"; exit 1; }
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 \
	  $(COVERAGE_DIR)/merged.dat
	$(PYTHON) dv/tests/coverage_summary.py $(COVERAGE_DIR)/merged.dat \
	  --results $(COVERAGE_DIR)/results --data $(COVERAGE_DIR)/data \
	  --output $(COVERAGE_DIR)/summary.txt
