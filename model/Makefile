# =============================================================================
# Makefile : Murphi model checks
# =============================================================================

RUMUR   ?= rumur
CC      ?= cc
CFLAGS  ?= -O2 -mcx16
BUILD   ?= ../build/model
TIMEOUT ?= 300

MODELS  := mhj_mem_port mhj_hash_pipe

.PHONY: model clean

model: $(MODELS:%=$(BUILD)/%)
	@set -e; for name in $(MODELS); do \
	  echo "== $$name"; \
	  if ! timeout $(TIMEOUT) $(BUILD)/$$name > $(BUILD)/$$name.log 2>&1; then \
	    grep -v "thread .* states explored" $(BUILD)/$$name.log | tail -40; \
	    echo "$$name: FAILED"; exit 1; \
	  fi; \
	  grep -A2 "^State Space Explored" $(BUILD)/$$name.log | tail -1; \
	  echo "$$name: no error found"; \
	done

$(BUILD)/%.c: %.m | $(BUILD)
	@command -v $(RUMUR) > /dev/null || { echo "rumur not found (apt-get install rumur)"; exit 1; }
	$(RUMUR) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
