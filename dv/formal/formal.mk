# =============================================================================
# formal.mk : SymbiYosys proofs and harness simulations
# =============================================================================

FORMAL_SRC_DIR   := dv/formal
FORMAL_BUILD_DIR := build/formal
FORMAL_LIMIT     := 600
FORMAL_JOBS_MAX  := 2

# Group name, .sby file and task (empty for a file without tasks). The
# longest job comes first, so that the others run beside it.
FORMAL_JOBS := replay_tail:replay:tail \
               replay_window:replay:window \
               replay_wrap:replay:wrap \
               credit:credit: \
               tracker:tracker:proof \
               tracker_order:tracker:order \
               posted:posted:order \
               posted_bound:posted:bound \
               ctm_flush:ctm:flush

# Jobs that hold only properties known to fail on the current design. Their
# .sby task sets "expect fail", so sby exits 0 on FAIL. Each is listed in the
# known-issues list and does not fail the target.
FORMAL_KNOWN :=

FORMAL_SIMS  := credit replay ctm tracker posted
FORMAL_SEEDS := 1 2

# The replay unit, the tracker table and the bridge take their sizes from the
# shared package, so their proofs read a copy of the package with the buffer,
# the index, the tag count and the writes outstanding narrowed.
FORMAL_NARROW := $(FORMAL_BUILD_DIR)/narrow/frp_pkg.sv
FORMAL_SIZES  := REPLAY_BYTES=1024 REPLAY_TLPS=16 TAGS=4 M_WR_OUT=4 STAMP_W=6

# Proofs that a mutant of the table equals the design. Each reads a copy of
# the row's file with the row applied and the module renamed. make formal
# runs them last, since a waiver of the mutant table rests on them.
FORMAL_MUTANT_JOBS := pack_m44:pack_m44:
FORMAL_MUTANT_DIR  := $(FORMAL_BUILD_DIR)/mutant
FORMAL_MUTANT_LIMIT := 1800

formal_name = $(firstword $(subst :, ,$(1)))
formal_job  = $(filter $(1):%,$(FORMAL_JOBS) $(FORMAL_KNOWN) $(FORMAL_MUTANT_JOBS))

FORMAL_PROOF_NAMES := $(foreach job,$(FORMAL_JOBS) $(FORMAL_KNOWN),$(call formal_name,$(job)))
FORMAL_MUTANT_NAMES := $(foreach job,$(FORMAL_MUTANT_JOBS),$(call formal_name,$(job)))

.PHONY: formal formal-proof formal-sim formal-mutants

# Proofs, then the harness simulations. Both run, and either fails the target.
formal:
	@status=0; start=$$(date +%s); \
	$(MAKE) --no-print-directory formal-proof || status=1; \
	$(MAKE) --no-print-directory formal-sim || status=1; \
	$(MAKE) --no-print-directory formal-mutants || status=1; \
	echo "formal: $$(( $$(date +%s) - start )) s in all"; \
	exit $$status

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------

$(FORMAL_NARROW): rtl/common/frp_pkg.sv $(FORMAL_SRC_DIR)/formal.mk
	@mkdir -p $(dir $@)
	@cp $< $@.tmp
	@for size in $(FORMAL_SIZES); do \
	  name=$${size%%=*}; value=$${size#*=}; \
	  sed -i -E "s/(localparam int unsigned $$name = )[0-9]+;/\1$$value;/" $@.tmp; \
	  grep -q "localparam int unsigned $$name = $$value;" $@.tmp \
	    || { echo "formal: $$name not found in $<"; rm -f $@.tmp; exit 1; }; \
	done
	@mv $@.tmp $@

# Jobs run two at a time, and each writes one result line. Only PASS with
# exit code 0 counts: FAIL, UNKNOWN, TIMEOUT, ERROR or a missing status fail.
# A known job counts when it ends in FAIL with exit code 0. sby resolves the
# file lists from the repository root.
formal-proof: $(FORMAL_NARROW)
	@command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD_DIR)
	@rm -f $(addprefix $(FORMAL_BUILD_DIR)/,$(addsuffix .result,$(FORMAL_PROOF_NAMES)))
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS_MAX) \
	  $(addprefix formal-job-,$(FORMAL_PROOF_NAMES)) > /dev/null 2>&1 || true
	@status=0; \
	for name in $(FORMAL_PROOF_NAMES); do \
	  result=$(FORMAL_BUILD_DIR)/$$name.result; \
	  if [ -s $$result ]; then cat $$result; else echo "formal $$name: FAIL, no result"; status=1; fi; \
	  grep -q FAIL $$result 2> /dev/null && status=1; \
	done; \
	exit $$status

# -----------------------------------------------------------------------------
# Mutant equivalence
# -----------------------------------------------------------------------------

$(FORMAL_MUTANT_DIR)/frp_dl_tx_pack_m44.sv: rtl/dl_tx/frp_dl_tx_pack.sv dv/mutants/mutants.csv \
                                            $(FORMAL_SRC_DIR)/mutant_copy.py
	@python3 $(FORMAL_SRC_DIR)/mutant_copy.py m44 $@

formal-job-pack_m44: $(FORMAL_MUTANT_DIR)/frp_dl_tx_pack_m44.sv

# Same result lines as formal-proof, one job at a time
formal-mutants:
	@command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD_DIR)
	@status=0; \
	for name in $(FORMAL_MUTANT_NAMES); do \
	  result=$(FORMAL_BUILD_DIR)/$$name.result; rm -f $$result; \
	  $(MAKE) --no-print-directory FORMAL_LIMIT=$(FORMAL_MUTANT_LIMIT) formal-job-$$name \
	    > /dev/null 2>&1 || true; \
	  if [ -s $$result ]; then cat $$result; else echo "formal $$name: FAIL, no result"; status=1; fi; \
	  grep -q FAIL $$result 2> /dev/null && status=1; \
	done; \
	exit $$status

formal-job-%: $(FORMAL_NARROW)
	@job='$(call formal_job,$*)'; rest=$${job#*:}; file=$${rest%%:*}; task=$${rest#*:}; \
	name=$*; sby_file=$(FORMAL_SRC_DIR)/$$file.sby; dir=$(FORMAL_BUILD_DIR)/$$name; \
	log=$(FORMAL_BUILD_DIR)/$$name.log; result=$(FORMAL_BUILD_DIR)/$$name.result; \
	if [ -n "$$task" ]; then prefix="($$task): *"; group=2; else prefix=""; group=1; fi; \
	mode=$$(sed -n -E "s/^$$prefix""mode +([a-z]+).*/\\$$group/p" $$sby_file | tail -n 1); \
	depth=$$(sed -n -E "s/^$$prefix""depth +([0-9]+).*/\\$$group/p" $$sby_file | tail -n 1); \
	start=$$(date +%s); \
	timeout $(FORMAL_LIMIT) sby -f $$sby_file $$task -d $$dir > $$log 2>&1; \
	rc=$$?; \
	time=$$(( $$(date +%s) - start )); \
	status=$$(cut -d ' ' -f 1 $$dir/status 2> /dev/null); \
	failed=$$(sed -n -E 's/.*failed assertion [^ ]*\.([a-z_0-9]+) .*/\1/p' $$log | sort -u | tr '\n' ' '); \
	case "$$mode" in \
	  prove) reach="unbounded, k-induction of depth $$depth";; \
	  cover) reach="cover, every cover reached within $$depth cycles";; \
	  *)     reach="bounded to $$depth cycles from reset";; \
	esac; \
	if [ $$rc -eq 124 ]; then \
	  line="FAIL, time-out after $(FORMAL_LIMIT) s"; \
	elif echo ' $(FORMAL_KNOWN) ' | grep -q " $$name:"; then \
	  if [ $$rc -eq 0 ] && [ "$$status" = FAIL ] && [ -n "$$failed" ]; then \
	    line="known failure of $$failed($$time s), see the known-issues list"; \
	  elif [ "$$status" = PASS ]; then \
	    line="passes now, take it off the known-issues list"; \
	  else \
	    line="FAIL ($${status:-no status}, exit $$rc), see $$log"; \
	  fi; \
	elif [ $$rc -ne 0 ] || [ "$$status" != PASS ] || [ -z "$$mode" ] || [ -z "$$depth" ]; then \
	  line="FAIL ($${status:-no status}, exit $$rc), $$reach, $${failed:+failed $$failed}see $$log"; \
	else \
	  line="pass, $$reach, $$time s"; \
	fi; \
	echo "formal $$name: $$line" > $$result

# -----------------------------------------------------------------------------
# Harness simulations
# -----------------------------------------------------------------------------

# Each harness runs its concurrent assertions under random stimulus, two
# builds at a time. The testbench ends with $fatal if its stimulus missed a
# case.
formal-sim:
	@command -v verilator > /dev/null || { echo "formal-sim: verilator not found"; exit 1; }
	@rm -f $(foreach sim,$(FORMAL_SIMS),$(FORMAL_BUILD_DIR)/sim_$(sim)/result)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS_MAX) \
	  $(addprefix formal-sim-,$(FORMAL_SIMS)) > /dev/null 2>&1 || true
	@status=0; \
	for sim in $(FORMAL_SIMS); do \
	  result=$(FORMAL_BUILD_DIR)/sim_$$sim/result; \
	  if [ -s $$result ]; then cat $$result; else echo "formal-sim $$sim: FAIL, no result"; status=1; fi; \
	  grep -q FAIL $$result 2> /dev/null && status=1; \
	done; \
	exit $$status

formal-sim-%:
	@sim=$*; obj=$(FORMAL_BUILD_DIR)/sim_$$sim; result=$$obj/result; \
	mkdir -p $$obj; rm -f $$result; \
	if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	     -f $(FORMAL_SRC_DIR)/$${sim}_sim.f --top-module frp_formal_$${sim}_tb \
	     --Mdir $$obj -o sim > $$obj/build.log 2>&1; then \
	  echo "formal-sim $$sim: FAIL, build, see $$obj/build.log" > $$result; exit 0; \
	fi; \
	for seed in $(FORMAL_SEEDS); do \
	  $$obj/sim +verilator+seed+$$seed > $$obj/seed$$seed.log 2>&1; \
	  rc=$$?; \
	  summary=$$(grep -E '^[a-z]+ harness: [0-9]+ cycles' $$obj/seed$$seed.log); \
	  if [ $$rc -ne 0 ] || [ -z "$$summary" ] || grep -q -E '%Error|%Fatal' $$obj/seed$$seed.log; then \
	    echo "formal-sim $$sim seed $$seed: FAIL, see $$obj/seed$$seed.log" >> $$result; \
	  else \
	    echo "formal-sim $$sim seed $$seed: pass, $$summary" >> $$result; \
	  fi; \
	done
