# =============================================================================
# formal.mk : SymbiYosys proofs and harness simulations
# =============================================================================

FORMAL_SRC_DIR   := dv/formal
FORMAL_BUILD_DIR := build/formal
FORMAL_LIMIT     := 1800

# Group name, .sby file and task (empty for a file without tasks)
FORMAL_JOBS := credit:credit: \
               replay_window:replay:window \
               replay_tail:replay:tail \
               ctm_flush:ctm:flush

# Jobs that hold only properties known to fail on the current design. Their
# .sby task sets "expect fail", so sby exits 0 on FAIL. Each is listed in the
# known-issues list and does not fail the target.
FORMAL_KNOWN := ctm_known:ctm:known

FORMAL_SIMS  := credit replay ctm
FORMAL_SEEDS := 1 2

.PHONY: formal formal-proof formal-sim

# Proofs, then the harness simulations. Both run, and either fails the target.
formal:
	@status=0; \
	$(MAKE) --no-print-directory formal-proof || status=1; \
	$(MAKE) --no-print-directory formal-sim || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------

# sby resolves the file lists from the repository root. Only PASS with exit
# code 0 counts: FAIL, UNKNOWN, TIMEOUT, ERROR or a missing status fail. A
# known job counts when it ends in FAIL with exit code 0.
formal-proof:
	@command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD_DIR)
	@status=0; \
	for job in $(FORMAL_JOBS); do \
	  name=$${job%%:*}; rest=$${job#*:}; file=$${rest%%:*}; task=$${rest#*:}; \
	  sby_file=$(FORMAL_SRC_DIR)/$$file.sby; \
	  dir=$(FORMAL_BUILD_DIR)/$$name; \
	  prefix=$${task:+$$task: *}; \
	  mode=$$(sed -n -E "s/^$$prefix""mode +([a-z]+).*/\1/p" $$sby_file | tail -n 1); \
	  depth=$$(sed -n -E "s/^$$prefix""depth +([0-9]+).*/\1/p" $$sby_file | tail -n 1); \
	  start=$$(date +%s); \
	  timeout $(FORMAL_LIMIT) sby -f $$sby_file $$task -d $$dir > $(FORMAL_BUILD_DIR)/$$name.log 2>&1; \
	  rc=$$?; \
	  end=$$(date +%s); \
	  result=$$(cut -d ' ' -f 1 $$dir/status 2> /dev/null); \
	  if [ "$$mode" = prove ]; then \
	    reach="unbounded, k-induction of depth $$depth"; \
	  else \
	    reach="bounded to $$depth cycles from reset"; \
	  fi; \
	  if [ $$rc -eq 124 ]; then \
	    echo "formal $$name: FAIL, time-out after $(FORMAL_LIMIT) s"; status=1; \
	  elif [ $$rc -ne 0 ] || [ "$$result" != PASS ] || [ -z "$$mode" ] || [ -z "$$depth" ]; then \
	    echo "formal $$name: FAIL ($${result:-no status}, exit $$rc), $$reach, see $(FORMAL_BUILD_DIR)/$$name.log"; \
	    grep -E 'failed assertion|Assert failed' $(FORMAL_BUILD_DIR)/$$name.log | sort -u | head -n 5; \
	    status=1; \
	  else \
	    echo "formal $$name: pass, $$reach, $$((end - start)) s"; \
	  fi; \
	done; \
	for job in $(FORMAL_KNOWN); do \
	  name=$${job%%:*}; rest=$${job#*:}; file=$${rest%%:*}; task=$${rest#*:}; \
	  dir=$(FORMAL_BUILD_DIR)/$$name; \
	  start=$$(date +%s); \
	  timeout $(FORMAL_LIMIT) sby -f $(FORMAL_SRC_DIR)/$$file.sby $$task -d $$dir > $(FORMAL_BUILD_DIR)/$$name.log 2>&1; \
	  rc=$$?; \
	  end=$$(date +%s); \
	  result=$$(cut -d ' ' -f 1 $$dir/status 2> /dev/null); \
	  failed=$$(sed -n -E 's/.*failed assertion [^ ]*\.([a-z_0-9]+) .*/\1/p' $(FORMAL_BUILD_DIR)/$$name.log | sort -u | tr '\n' ' '); \
	  if [ $$rc -eq 0 ] && [ "$$result" = FAIL ] && [ -n "$$failed" ]; then \
	    echo "formal $$name: known failure of $$failed($$((end - start)) s), see the known-issues list"; \
	  elif [ "$$result" = PASS ]; then \
	    echo "formal $$name: passes now, take it off the known-issues list"; \
	  else \
	    echo "formal $$name: FAIL ($${result:-no status}, exit $$rc), see $(FORMAL_BUILD_DIR)/$$name.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# -----------------------------------------------------------------------------
# Harness simulations
# -----------------------------------------------------------------------------

# Each harness runs its concurrent assertions under random stimulus. The
# testbench ends with $fatal if its stimulus missed a case.
formal-sim:
	@command -v verilator > /dev/null || { echo "formal-sim: verilator not found"; exit 1; }
	@status=0; \
	for sim in $(FORMAL_SIMS); do \
	  obj=$(FORMAL_BUILD_DIR)/sim_$$sim; \
	  mkdir -p $$obj; \
	  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	       -f $(FORMAL_SRC_DIR)/$${sim}_sim.f --top-module frp_formal_$${sim}_tb \
	       --Mdir $$obj -o sim > $$obj/build.log 2>&1; then \
	    echo "formal-sim $$sim: FAIL, build, see $$obj/build.log"; status=1; continue; \
	  fi; \
	  for seed in $(FORMAL_SEEDS); do \
	    $$obj/sim +verilator+seed+$$seed > $$obj/seed$$seed.log 2>&1; \
	    rc=$$?; \
	    summary=$$(grep -E '^[a-z]+ harness: [0-9]+ cycles' $$obj/seed$$seed.log); \
	    if [ $$rc -ne 0 ] || [ -z "$$summary" ] || grep -q -E '%Error|%Fatal' $$obj/seed$$seed.log; then \
	      echo "formal-sim $$sim seed $$seed: FAIL, see $$obj/seed$$seed.log"; status=1; \
	    else \
	      echo "formal-sim $$sim seed $$seed: pass, $$summary"; \
	    fi; \
	  done; \
	done; \
	exit $$status
