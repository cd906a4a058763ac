# =============================================================================
# Makefile
# Build and run the protocol models
# =============================================================================

MODEL_BUILD ?= ../build/model
MODELS      := vhq_qm_protocol vhq_qtab_pipeline
CC          := cc
CFLAGS      := -O2 -mcx16
LIMIT_S     := 300

RUMUR_FLAGS := --deadlock-detection off --counterexample-trace full

.PHONY: all clean FORCE
.SECONDARY:

all: $(addprefix $(MODEL_BUILD)/,$(addsuffix .result,$(MODELS)))
	@cat $^

$(MODEL_BUILD)/%.c: %.m | $(MODEL_BUILD)
	rumur $(RUMUR_FLAGS) --output $@ $<

$(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A run fails on any error, and on a run that does not finish in time
$(MODEL_BUILD)/%.result: $(MODEL_BUILD)/% FORCE
	@start=$$(date +%s); \
	timeout $(LIMIT_S) $< > $(MODEL_BUILD)/$*.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	states=$$(grep -o '[0-9]* states, [0-9]* rules fired' $(MODEL_BUILD)/$*.log | tail -1); \
	if [ $$rc -eq 124 ]; then echo "$*: did not finish in $(LIMIT_S) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$*.log; then \
	  grep -A3 -m1 'error trace' $(MODEL_BUILD)/$*.log; echo "$*: FAILED, see $(MODEL_BUILD)/$*.log"; exit 1; fi; \
	printf '%-20s %s in %s s\n' "$*" "$$states" "$$secs" > $@

$(MODEL_BUILD):
	mkdir -p $@

clean:
	rm -rf $(MODEL_BUILD)
