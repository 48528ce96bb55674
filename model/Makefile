# rumur checks of the link retry protocol; each model must report no error

BUILD ?= ../build/model
THREADS ?= $(shell nproc)
CFLAGS ?= -O2 -mcx16
LIMIT ?= 300

MODELS := retry_link retry_degrade retry_resets retry_tx_pipe tunnel_fence

.PHONY: all clean
.SECONDARY:

all: $(MODELS:%=$(BUILD)/%)
	@set -e; for m in $(MODELS); do \
	  echo "model $$m"; \
	  if ! timeout $(LIMIT) $(BUILD)/$$m > $(BUILD)/$$m.log 2>&1 || \
	     ! grep -q "No error found" $(BUILD)/$$m.log; then \
	    grep -v "explored in" $(BUILD)/$$m.log | tail -60; \
	    echo "model $$m FAILED"; exit 1; \
	  fi; \
	  grep "states, " $(BUILD)/$$m.log; \
	done; echo "models passed"

# the degrade and reset variants switch on their events in the same source
$(BUILD)/retry_link.m: retry_link.m | $(BUILD)
	cp $< $@

$(BUILD)/retry_degrade.m: retry_link.m | $(BUILD)
	sed 's/^  DEGRADE: false;/  DEGRADE: true;/' $< > $@

$(BUILD)/retry_resets.m: retry_link.m | $(BUILD)
	sed 's/^  RESETS: false;/  RESETS: true;/' $< > $@

$(BUILD)/retry_tx_pipe.m: retry_tx_pipe.m | $(BUILD)
	cp $< $@

$(BUILD)/tunnel_fence.m: tunnel_fence.m | $(BUILD)
	cp $< $@

# the generation taken from any IDLE link beat, which must fail; run by hand
$(BUILD)/tunnel_fence_any_idle.m: tunnel_fence.m | $(BUILD)
	sed 's/^  ANY_IDLE: false;/  ANY_IDLE: true;/' $< > $@

# the new generation taken while the completer still presents an old request, which must fail; run by hand
$(BUILD)/tunnel_fence_no_hold.m: tunnel_fence.m | $(BUILD)
	sed 's/^  HOLD: true;/  HOLD: false;/' $< > $@

$(BUILD)/%.c: $(BUILD)/%.m
	rumur --threads $(THREADS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
