# =============================================================================
# tools.mk : commands of the team's synthesis and simulation tools
# =============================================================================

GATESYN ?= gatesyn

# -----------------------------------------------------------------------------
# Commit of a run
# -----------------------------------------------------------------------------

# Writes $(1)/commit.txt at the start of a run: the commit, whether tracked
# files differed from it (clean, changed or unknown) and each changed file.
# A run on a changed tree is announced, and the release tables refuse it.
define record_commit
	@commit=$$(git -C $(CURDIR) rev-parse HEAD 2>/dev/null) || commit=unknown; \
	if ! changes=$$(git -C $(CURDIR) status --porcelain --untracked-files=no 2>/dev/null); then tree=unknown; \
	elif [ -z "$$changes" ]; then tree=clean; else tree=changed; fi; \
	{ echo "commit $$commit"; echo "tree $$tree"; echo "time $$(date -u +%Y-%m-%dT%H:%M:%SZ)"; \
	  printf '%s\n' "$$changes" | grep -v '^$$' | sed 's/^/changed /'; } > $(1)/commit.txt; \
	echo "run on commit $$commit, tree $$tree"; \
	test "$$tree" = clean || echo "WARNING: run on a $$tree tree, its figures are not of commit $$commit"
endef

# Appends the commit and tree state at the end of the run, within a recipe
# line and before its exit, so that a change made during the run shows
define record_end
end_commit=$$(git -C $(CURDIR) rev-parse HEAD 2>/dev/null) || end_commit=unknown; if ! end_changes=$$(git -C $(CURDIR) status --porcelain --untracked-files=no 2>/dev/null); then end_tree=unknown; elif [ -z "$$end_changes" ]; then end_tree=clean; else end_tree=changed; fi; printf 'end_commit %s\nend_tree %s\n' $$end_commit $$end_tree >> $(1)/commit.txt
endef

# Whole-design read: refuses latches, combinational loops, undriven and
# multiply driven nets.
elab:
	@command -v $(GATESYN) >/dev/null || { echo "elab: synthesis tool not found"; exit 1; }
	mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches -f $(FILELIST) $(addprefix -G ,$(TOP_PARAMS)) \
	  2>&1 | tee $(BUILD)/elab/elab.log; \
	  exit $${PIPESTATUS[0]}

# -----------------------------------------------------------------------------
# Synthesis and timing at the slow corner
# -----------------------------------------------------------------------------

# Optional here so that lint and test run without it; syn-check refuses an
# empty library list
-include syn/asap7.mk

SYN_DIR     := $(BUILD)/syn
SYN_THREADS ?= $(shell nproc)
SYN_COPIES  ?= syn/register_copies.txt
SYN_ARGS     = sdc=$(SYN_SDC) "libs=$(SYN_LIBS)" "dont_use=$(SYN_DONT_USE)" \
               "defines=$(SYN_DEFINES)" threads=$(SYN_THREADS)

.PHONY: synth synth-unit synth-units syn-check

syn-check:
	@command -v $(GATESYN) >/dev/null || { echo "synth: synthesis tool not found"; exit 1; }
	@test -n "$(strip $(SYN_LIBS))" || { echo "synth: no libraries, syn/asap7.mk is missing"; exit 1; }
	@for lib in $(SYN_LIBS); do \
	  test -r $$lib || { echo "synth: library $$lib not found (is FLOW_HOME set?)"; exit 1; }; \
	done
	@test -r $(SYN_COPIES) || { echo "synth: register copy list $(SYN_COPIES) not found"; exit 1; }

# Whole design, each unit kept as its own module for the area and path tables
synth: syn-check
	mkdir -p $(SYN_DIR)/full
	rm -f $(SYN_DIR)/full/commit.txt $(SYN_DIR)/full/time.txt $(SYN_DIR)/full/checks.txt
	$(call record_commit,$(SYN_DIR)/full)
	env time -f "elapsed_s %e max_rss_kb %M" -o $(SYN_DIR)/full/time.txt \
	$(GATESYN) tools/synth.tcl top=$(TOP) out=$(SYN_DIR)/full list=$(FILELIST) \
	  "keep=frp_rst_sync $(addprefix frp_,$(SYN_UNITS))" paths=5 $(SYN_ARGS) \
	  2>&1 | tee $(SYN_DIR)/full/synth.log; \
	  status=$${PIPESTATUS[0]}; $(call record_end,$(SYN_DIR)/full); exit $$status
	@cat $(SYN_DIR)/full/summary.txt $(SYN_DIR)/full/time.txt $(SYN_DIR)/full/commit.txt
	$(PYTHON) tools/check_synth.py $(SYN_DIR)/full $(SYN_COPIES) full rtl

# One unit with the shared package and common blocks: make synth-unit UNIT=dl_rx
synth-unit: syn-check
	@test -n "$(filter $(UNIT),$(SYN_UNITS))" || { echo "synth-unit: UNIT must be one of: $(SYN_UNITS)"; exit 1; }
	mkdir -p $(SYN_DIR)/$(UNIT)
	rm -f $(SYN_DIR)/$(UNIT)/commit.txt $(SYN_DIR)/$(UNIT)/time.txt $(SYN_DIR)/$(UNIT)/checks.txt
	$(call record_commit,$(SYN_DIR)/$(UNIT))
	grep -v -e '^-F' -e '^rtl/top/' $(FILELIST) > $(SYN_DIR)/$(UNIT)/files.f
	echo "-F rtl/$(UNIT)/$(UNIT).f" >> $(SYN_DIR)/$(UNIT)/files.f
	echo "$(if $(UNIT_PARAMS),reduced $(UNIT_PARAMS),full)" > $(SYN_DIR)/$(UNIT)/size.txt
	env time -f "elapsed_s %e max_rss_kb %M" -o $(SYN_DIR)/$(UNIT)/time.txt \
	$(GATESYN) tools/synth.tcl top=frp_$(UNIT) out=$(SYN_DIR)/$(UNIT) list=$(SYN_DIR)/$(UNIT)/files.f \
	  paths=10 stages=$(SYN_DIR)/$(UNIT)/stages "params=$(UNIT_PARAMS)" $(SYN_ARGS) \
	  2>&1 | tee $(SYN_DIR)/$(UNIT)/synth.log; \
	  status=$${PIPESTATUS[0]}; $(call record_end,$(SYN_DIR)/$(UNIT)); exit $$status
	@cat $(SYN_DIR)/$(UNIT)/size.txt $(SYN_DIR)/$(UNIT)/summary.txt $(SYN_DIR)/$(UNIT)/time.txt \
	  $(SYN_DIR)/$(UNIT)/commit.txt
	$(PYTHON) tools/check_synth.py $(SYN_DIR)/$(UNIT) $(SYN_COPIES) $(UNIT) rtl

# Every unit in turn; a unit that fails does not stop the others, but the
# target fails at the end
synth-units: syn-check
	@failed=""; \
	for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit > /dev/null 2>&1 || failed="$$failed $$unit"; \
	done; \
	for unit in $(SYN_UNITS); do \
	  printf '%-12s ' $$unit; grep -h '^wns_ps\|^cells' $(SYN_DIR)/$$unit/summary.txt 2>/dev/null | tr '\n' ' '; echo; \
	done; \
	test -z "$$failed" || { echo "synth-units: failed:$$failed"; exit 1; }

# -----------------------------------------------------------------------------
# Placement and routing of one unit, from its synthesized netlist
# -----------------------------------------------------------------------------

LAYPNR    ?= laypnr
PNR_DIR   := $(BUILD)/pnr
PNR_CORES ?= 4
PNR_JOBS  ?= 2

# laypnr's tree builder spends skew on timing unless -max_skew bounds it, and
# -load_ratio 1.0 loosens its slew aim, which takes out levels. OpenROAD's
# clock_tree_synthesis has neither, so syn/config.mk adds these only through
# FRP_CTS_BOUND_ARGS, for the units that it names.
PNR_CTS_BOUND_ARGS := -max_skew 50 -load_ratio 1.0

# Extraction rules for the estimated parasitics (estimate_rules.tcl), which
# the flow sources before the clock tree and global routing of the units that
# syn/config.mk names through FRP_ESTIMATE_TCL
PNR_ESTIMATE_TCL := $(CURDIR)/tools/estimate_rules.tcl

# The layout report counts the faults of the routed metal with laypnr's own
# check, which it sources as FRP_WIRING_TCL
PNR_WIRING_TCL := $(CURDIR)/tools/wiring_check.tcl

.PHONY: pnr pnr-unit pnr-layout pnr-check

# Every unit, two at a time on four cores each; a unit that fails does not
# stop the others, but the target fails at the end
pnr:
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(SYN_UNITS)); \
	status=$$?; \
	for unit in $(SYN_UNITS); do \
	  $(PYTHON) syn/check_layout.py $(PNR_DIR)/$$unit frp_$$unit | tail -1; \
	done; \
	exit $$status

pnr-unit-%:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory pnr-unit UNIT=$* > $(BUILD)/pnr-$*.log 2>&1 || \
	  { echo "pnr: $* failed, see $(BUILD)/pnr-$*.log"; exit 1; }
	@echo "pnr: $* passed"

# Synthesis of the unit, layout, then the check: make pnr-unit UNIT=link_ctrl
pnr-unit:
	$(MAKE) --no-print-directory synth-unit UNIT=$(UNIT) SIZE=$(LAYOUT_SIZE) SYN_THREADS=$(PNR_CORES)
	$(MAKE) --no-print-directory pnr-layout UNIT=$(UNIT)
	$(MAKE) --no-print-directory pnr-check UNIT=$(UNIT)

# Layout alone, from the netlist of synth-unit. The flow's make gets none of
# the flags of the make above it, because under the -k of make pnr it takes
# the files that a step writes beside its result for missing targets.
pnr-layout:
	@test -n "$(filter $(UNIT),$(SYN_UNITS))" || { echo "pnr-layout: UNIT must be one of: $(SYN_UNITS)"; exit 1; }
	@command -v $(LAYPNR) >/dev/null || { echo "pnr-layout: router not found"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "pnr-layout: FLOW_HOME is not set"; exit 1; }
	@test -r $(SYN_DIR)/$(UNIT)/frp_$(UNIT).v || { echo "pnr-layout: run make synth-unit UNIT=$(UNIT) first"; exit 1; }
	@grep -q '^$(LAYOUT_SIZE)' $(SYN_DIR)/$(UNIT)/size.txt 2> /dev/null \
	  || { echo "pnr-layout: the netlist is not of the $(LAYOUT_SIZE) size, run make synth-unit UNIT=$(UNIT) SIZE=$(LAYOUT_SIZE)"; exit 1; }
	rm -rf $(PNR_DIR)/$(UNIT)
	mkdir -p $(PNR_DIR)/$(UNIT)
	$(call record_commit,$(PNR_DIR)/$(UNIT))
	cd $(PNR_DIR)/$(UNIT) && \
	  start=$$(date +%s); \
	  env time -f "elapsed_s %e max_rss_kb %M" -o time.txt \
	  env MAKEFLAGS= MFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk FRP_UNIT=$(UNIT) \
	    OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
	    FRP_CTS_BOUND_ARGS="$(PNR_CTS_BOUND_ARGS)" FRP_ESTIMATE_TCL=$(PNR_ESTIMATE_TCL) \
	    FRP_WIRING_TCL=$(PNR_WIRING_TCL) \
	    > flow.log 2>&1; \
	  status=$$?; \
	  echo "run_time_s $$(( $$(date +%s) - start ))" > run_time.txt; \
	  $(call record_end,.); \
	  tail -20 flow.log; \
	  exit $$status

pnr-check:
	$(PYTHON) syn/check_layout.py $(PNR_DIR)/$(UNIT) frp_$(UNIT)

# -----------------------------------------------------------------------------
# Equivalence of each routed unit against its RTL
# -----------------------------------------------------------------------------

EQCHECK  ?= eqcheck
EQ_DIR   := $(BUILD)/eq
EQ_WALL  ?= 3600
EQ_CORES ?= 4

.PHONY: equiv equiv-unit

# Every unit in turn; the target fails if any unit is not proved equal
equiv:
	@mkdir -p $(BUILD)
	@failed=""; \
	for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory equiv-unit UNIT=$$unit > $(BUILD)/eqcheck-$$unit.log 2>&1 \
	    && echo "equiv: $$unit equivalent, $$(sed -n 's/^commit //p; s/^tree /tree /p' $(EQ_DIR)/$$unit/commit.txt | tr '\n' ' ')" \
	    || { echo "equiv: $$unit not proved, see $(BUILD)/eqcheck-$$unit.log"; failed="$$failed $$unit"; }; \
	done; \
	test -z "$$failed" || { echo "equiv: not proved:$$failed"; exit 1; }

# Job file of one proof of a netlist in/net.v against the reference in/$(1).v:
# $(2) the reference findings, $(3) the suffix of the report and log names,
# $(4) the job file. An x of the reference (reads past an array end,
# constants left open) may take any value where the findings name one, and
# only there.
define eq_job
golden_x=free; \
grep -qE '^(x|undriven|full_case|parallel_case) ' $(2) && golden_x=dont_care; \
{ echo "input_paths:"; \
  echo "  - ['in/$(1).v', 'in/$(1).v.boxes']"; \
  echo "  - ['in/net.v', 'in/$(1).v.boxes']"; \
  echo "verilog_design1_top: 'frp_$(UNIT)'"; \
  echo "verilog_design2_top: 'frp_$(UNIT)'"; \
  echo "liberty_files: [$$(printf "'%s', " $(SYN_LIBS) | sed 's/, $$//')]"; \
  echo "mode: replace"; \
  echo "golden_x: $$golden_x"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk_i']"; \
  echo "hints: ['in/stages']"; \
  echo "budget_wall_s: $(EQ_WALL)"; \
  echo "threads: $(EQ_CORES)"; \
  echo "report_json: 'report$(3).json'"; \
  echo "log_file: 'eqcheck$(3).log'"; \
} > $(4)
endef

# The RTL of a unit against the RTL of an earlier commit: the netlist of
# synth-unit (HEAD's RTL) is proved equal to the reference of BASE's RTL and
# to the reference of HEAD's, so a change such as a file split is shown to
# keep the behaviour. BASE's rtl/ is taken from git into the run folder.
# make equiv-rtl UNIT=rx_buf BASE=<commit> [SIZE=reduced]
ERTL_DIR := $(BUILD)/eq-rtl

.PHONY: equiv-rtl

equiv-rtl: syn-check
	@test -n "$(filter $(UNIT),$(SYN_UNITS))" || { echo "equiv-rtl: UNIT must be one of: $(SYN_UNITS)"; exit 1; }
	@test -n "$(BASE)" || { echo "equiv-rtl: BASE=<commit> is required"; exit 1; }
	@command -v $(EQCHECK) >/dev/null || { echo "equiv-rtl: equivalence checker not found"; exit 1; }
	@git -C $(CURDIR) rev-parse --verify -q $(BASE)^{commit} > /dev/null || { echo "equiv-rtl: $(BASE) is not a commit"; exit 1; }
	$(MAKE) --no-print-directory synth-unit UNIT=$(UNIT) SIZE=$(SIZE)
	rm -rf $(ERTL_DIR)/$(UNIT)
	mkdir -p $(ERTL_DIR)/$(UNIT)/base $(ERTL_DIR)/$(UNIT)/base_ref $(ERTL_DIR)/$(UNIT)/in
	$(call record_commit,$(ERTL_DIR)/$(UNIT))
	echo "base $$(git -C $(CURDIR) rev-parse $(BASE))" >> $(ERTL_DIR)/$(UNIT)/commit.txt
	git -C $(CURDIR) archive $(BASE) rtl | tar -x -C $(ERTL_DIR)/$(UNIT)/base
	grep -v -e '^-F' -e '^rtl/top/' $(ERTL_DIR)/$(UNIT)/base/$(FILELIST) > $(ERTL_DIR)/$(UNIT)/base/files.f
	echo "-F rtl/$(UNIT)/$(UNIT).f" >> $(ERTL_DIR)/$(UNIT)/base/files.f
	cd $(ERTL_DIR)/$(UNIT)/base && $(GATESYN) $(CURDIR)/tools/synth.tcl top=frp_$(UNIT) out=$(CURDIR)/$(ERTL_DIR)/$(UNIT)/base_ref \
	  list=files.f ref_only=1 "params=$(UNIT_PARAMS)" sdc=$(CURDIR)/$(SYN_SDC) "libs=$(SYN_LIBS)" \
	  "dont_use=$(SYN_DONT_USE)" "defines=$(SYN_DEFINES)" threads=$(SYN_THREADS) > $(CURDIR)/$(ERTL_DIR)/$(UNIT)/base_ref.log 2>&1 \
	  || { tail -20 $(CURDIR)/$(ERTL_DIR)/$(UNIT)/base_ref.log; echo "equiv-rtl: no reference of $(BASE)"; exit 1; }
	cp $(ERTL_DIR)/$(UNIT)/base_ref/ref.v $(ERTL_DIR)/$(UNIT)/in/base.v
	cp $(ERTL_DIR)/$(UNIT)/base_ref/ref.v.boxes $(ERTL_DIR)/$(UNIT)/in/base.v.boxes
	cp $(ERTL_DIR)/$(UNIT)/base_ref/ref.findings $(ERTL_DIR)/$(UNIT)/in/base.findings
	cp $(SYN_DIR)/$(UNIT)/ref.v $(ERTL_DIR)/$(UNIT)/in/head.v
	cp $(SYN_DIR)/$(UNIT)/ref.v.boxes $(ERTL_DIR)/$(UNIT)/in/head.v.boxes
	cp $(SYN_DIR)/$(UNIT)/ref.findings $(ERTL_DIR)/$(UNIT)/in/head.findings
	cp $(SYN_DIR)/$(UNIT)/frp_$(UNIT).v $(ERTL_DIR)/$(UNIT)/in/net.v
	cp -r $(SYN_DIR)/$(UNIT)/stages $(ERTL_DIR)/$(UNIT)/in/stages
	@status=0; for golden in base head; do \
	  $(call eq_job,$$golden,$(ERTL_DIR)/$(UNIT)/in/$$golden.findings,_$$golden,$(ERTL_DIR)/$(UNIT)/job_$$golden.yaml); \
	  ( cd $(ERTL_DIR)/$(UNIT) && start=$$(date +%s); \
	    env time -f "elapsed_s %e max_rss_kb %M" -o time_$$golden.txt \
	    $(EQCHECK) --config job_$$golden.yaml > eqcheck_$$golden.out 2>&1; \
	    code=$$?; echo "$$golden exit $$code run_time_s $$(( $$(date +%s) - start )) $$(cat time_$$golden.txt)" >> status.txt; \
	    grep -h 'Verdict' eqcheck_$$golden.out || tail -5 eqcheck_$$golden.out; exit $$code ) || status=1; \
	done; \
	cd $(ERTL_DIR)/$(UNIT) && $(call record_end,.); cat status.txt; grep '^commit \|^tree \|^base ' commit.txt; \
	test $$status -eq 0 || { echo "equiv-rtl: $(UNIT) not proved equal to $(BASE)"; exit 1; }; \
	echo "equiv-rtl: $(UNIT) at HEAD proved equal to $(BASE)"

# The reference, its black boxes and the stages come from synth-unit, the
# netlist from pnr-unit. The checker refuses inputs in its working folder and
# paths through links, so copies go one folder below.
equiv-unit:
	@test -n "$(filter $(UNIT),$(SYN_UNITS))" || { echo "equiv-unit: UNIT must be one of: $(SYN_UNITS)"; exit 1; }
	@command -v $(EQCHECK) >/dev/null || { echo "equiv-unit: equivalence checker not found"; exit 1; }
	@for file in $(SYN_DIR)/$(UNIT)/ref.v $(SYN_DIR)/$(UNIT)/ref.v.boxes $(SYN_DIR)/$(UNIT)/ref.findings \
	             $(SYN_DIR)/$(UNIT)/stages/ladder.txt $(PNR_DIR)/$(UNIT)/results/asap7/frp_$(UNIT)/base/6_final.v; do \
	  test -r $$file || { echo "equiv-unit: $$file is missing, run make pnr-unit UNIT=$(UNIT)"; exit 1; }; \
	done
	rm -rf $(EQ_DIR)/$(UNIT)
	mkdir -p $(EQ_DIR)/$(UNIT)/in
	$(call record_commit,$(EQ_DIR)/$(UNIT))
	cp $(SYN_DIR)/$(UNIT)/ref.v $(SYN_DIR)/$(UNIT)/ref.v.boxes $(EQ_DIR)/$(UNIT)/in/
	cp $(PNR_DIR)/$(UNIT)/results/asap7/frp_$(UNIT)/base/6_final.v $(EQ_DIR)/$(UNIT)/in/net.v
	cp -r $(SYN_DIR)/$(UNIT)/stages $(EQ_DIR)/$(UNIT)/in/stages
	@$(call eq_job,ref,$(SYN_DIR)/$(UNIT)/ref.findings,,$(EQ_DIR)/$(UNIT)/job.yaml)
	cd $(EQ_DIR)/$(UNIT) && start=$$(date +%s); \
	  env time -f "elapsed_s %e max_rss_kb %M" -o time.txt \
	  $(EQCHECK) --config job.yaml > eqcheck.out 2>&1; \
	  status=$$?; \
	  echo "exit $$status run_time_s $$(( $$(date +%s) - start ))" > status.txt; \
	  $(call record_end,.); \
	  grep -h 'Verdict' eqcheck.out || tail -5 eqcheck.out; \
	  grep '^commit \|tree ' commit.txt; \
	  exit $$status
