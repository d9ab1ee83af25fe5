# Murphi models of the load-store unit

BUILD ?= build
MURPHI_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
MURPHI_OUT := $(BUILD)/murphi
MURPHI_MODELS := fl_lsu_msg fl_lsu_pipe
MURPHI_THREADS ?= 2
RUMUR ?= rumur
MURPHI_CC ?= cc
MURPHI_CFLAGS := -O2 -mcx16 -pthread

# Each rule flag that, set false, must make the checker fail
MURPHI_FAULTS := \
  fl_lsu_msg:SHARED_RESET \
  fl_lsu_msg:DROP_LATE_RESPONSE \
  fl_lsu_msg:DISTINCT_LANE_TAGS \
  fl_lsu_pipe:SAME_CYCLE_COMPARE \
  fl_lsu_pipe:LOAD_ORDER_AT_ACCEPT \
  fl_lsu_pipe:ACQUIRE_BEFORE_SEARCH \
  fl_lsu_pipe:FENCE_BEFORE_SEARCH \
  fl_lsu_pipe:DRAIN_FORCE \
  fl_lsu_pipe:DRAIN_OVERLAP_ORDER \
  fl_lsu_pipe:LOST_FORWARD_SEARCH

.PHONY: model model-faults
.SECONDARY: $(addprefix $(MURPHI_OUT)/,$(MURPHI_MODELS))

model: $(addprefix $(MURPHI_OUT)/,$(addsuffix .log,$(MURPHI_MODELS)))
	@for m in $(MURPHI_MODELS); do \
	  echo "model $$m:"; \
	  grep -E "states, .* rules fired" $(MURPHI_OUT)/$$m.log; \
	done

$(MURPHI_OUT)/%: $(MURPHI_DIR)%.m
	@mkdir -p $(MURPHI_OUT)
	$(RUMUR) --quiet --threads $(MURPHI_THREADS) --pack-state off --output $@.c $<
	$(MURPHI_CC) $(MURPHI_CFLAGS) -o $@ $@.c

# Run a model and keep its log, failing on any error
$(MURPHI_OUT)/%.log: $(MURPHI_OUT)/%
	@echo "checking $*"
	@./$< --counterexample-trace off > $@.tmp 2>&1 || { cat $@.tmp; exit 1; }
	@mv $@.tmp $@
	@grep -q "No error found" $@ || { cat $@; exit 1; }

# Confirm that each removed rule brings back a counterexample
model-faults:
	@mkdir -p $(MURPHI_OUT)/faults
	@for f in $(MURPHI_FAULTS); do \
	  m=$${f%%:*}; flag=$${f#*:}; out=$(MURPHI_OUT)/faults/$$m-$$flag; \
	  sed "s/^  $$flag : true;/  $$flag : false;/" $(MURPHI_DIR)$$m.m > $$out.m; \
	  grep -q "^  $$flag : false;" $$out.m || { echo "no flag $$flag in $$m"; exit 1; }; \
	  $(RUMUR) --quiet --threads $(MURPHI_THREADS) --pack-state off --output $$out.c $$out.m || exit 1; \
	  $(MURPHI_CC) $(MURPHI_CFLAGS) -o $$out $$out.c || exit 1; \
	  if ./$$out > $$out.log 2>&1; then \
	    echo "$$m with $$flag false: no counterexample"; exit 1; \
	  fi; \
	  echo "$$m with $$flag false: $$(grep -m1 -E 'failed|Assertion' $$out.log | sed 's/^[[:space:]]*//')"; \
	done
