# =============================================================================
# model.mk : build and run the Murphi protocol models
# =============================================================================

MODEL_SRC_DIR   := dv/murphi
MODEL_BUILD_DIR := build/model
MODEL_NAMES     := acknak_link dl_pipeline vc1_negotiation
MODEL_TIMEOUT   := 300
MODEL_CFLAGS    := -O2 -mcx16
MODEL_RUMUR     := rumur --deadlock-detection stuck

MODEL_BINS := $(addprefix $(MODEL_BUILD_DIR)/,$(MODEL_NAMES))

.PHONY: model

# Each verifier must end with no error inside the limit. A missing rumur, a
# failed build, a time-out or any error fails the target.
model: $(MODEL_BINS)
	@status=0; \
	for name in $(MODEL_NAMES); do \
	  log=$(MODEL_BUILD_DIR)/$$name.log; \
	  start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD_DIR)/$$name > $$log 2>&1; \
	  rc=$$?; \
	  end=$$(date +%s); \
	  states=$$(grep -E '^[[:space:]]*[0-9]+ states, ' $$log | tail -n 1 | sed 's/^[[:space:]]*\([0-9]*\) states.*/\1/'); \
	  if [ $$rc -eq 124 ]; then \
	    echo "model $$name: FAIL, time-out after $(MODEL_TIMEOUT) s"; status=1; \
	  elif [ $$rc -ne 0 ] || ! grep -q 'No error found' $$log || [ -z "$$states" ]; then \
	    echo "model $$name: FAIL (exit $$rc), see $$log"; \
	    grep -E -A2 'error trace for the error|deadlock' $$log | head -n 6; \
	    status=1; \
	  else \
	    echo "model $$name: pass, $$states states, $$((end - start)) s"; \
	  fi; \
	done; \
	exit $$status

$(MODEL_BUILD_DIR)/%: $(MODEL_BUILD_DIR)/%.c
	cc $(MODEL_CFLAGS) -o $@ $< -lpthread

$(MODEL_BUILD_DIR)/%.c: $(MODEL_SRC_DIR)/%.m | $(MODEL_BUILD_DIR)
	@command -v rumur > /dev/null || { echo "model: rumur not found"; exit 1; }
	$(MODEL_RUMUR) --output $@ $<

$(MODEL_BUILD_DIR):
	mkdir -p $@

.PRECIOUS: $(MODEL_BUILD_DIR)/%.c
