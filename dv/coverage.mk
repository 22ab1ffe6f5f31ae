# =============================================================================
# coverage.mk : line, branch and cover point summary of the test run
# =============================================================================

BUILD        ?= build
PYTHON       ?= python3
COVERAGE_DIR := $(BUILD)/coverage
COVER_WAIVERS := dv/tests/cover_waivers.txt

.PHONY: coverage

# The test target builds with line and user coverage and leaves one data file
# per test, so the suite runs once for both. The summary fails when no data,
# an unreadable data file or an empty unit is found, when the total is under
# the target, and on a cover point never hit that the waiver list does not
# name with a reason.
coverage:
	@ls $(COVERAGE_DIR)/data/*.dat > /dev/null 2>&1 || \
	  { echo "coverage: no coverage data, run make test first"; exit 1; }
	rm -rf $(COVERAGE_DIR)/annotated
	rm -f $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/summary.txt
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 \
	  $(COVERAGE_DIR)/merged.dat > /dev/null
	$(PYTHON) dv/tests/coverage_summary.py $(COVERAGE_DIR)/merged.dat \
	  --results $(COVERAGE_DIR)/results --data $(COVERAGE_DIR)/data \
	  --waivers $(COVER_WAIVERS) --output $(COVERAGE_DIR)/summary.txt
