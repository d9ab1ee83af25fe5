# Mispredict restart measurement

# This file is read before tb.mk, so the prerequisites name the default build and the programs
# directly, and the recipe uses the run helpers of tb.mk.
RECOVER_PROGS := chain_local c_mix
RECOVER_NEEDS := $(BUILD)/tb_default/Vtb_default \
	$(foreach p,$(RECOVER_PROGS),$(PROG_DIR)/$(p).hex $(PROG_DIR)/$(p).trace)

# Clean stimulus and frequent mispredicts, so that every figure is the pipeline's own
RECOVER_JOBS = $(foreach p,$(RECOVER_PROGS),$(call tb_job,top-mispredict,default,$(p),$(p), \
	$(TB_CLEAN) +mispredict=25 +measure_restart=1 +seed=4))

# Every run must pass its checker and report at least one recovered mispredict
.PHONY: top-mispredict
top-mispredict: $(RECOVER_NEEDS)
	@$(call tb_execute,top-mispredict,$(RECOVER_JOBS),$(RECOVER_PROGS))
	@for run in $(RECOVER_PROGS); do \
	  count=$$(sed -n 's/.*: \([0-9]*\) mispredicts recovered$$/\1/p' \
	    $(BUILD)/tb_logs/top-mispredict/$$run.log); \
	  if [ -z "$$count" ] || [ "$$count" -eq 0 ]; then \
	    echo "top-mispredict: $$run recovered no mispredict"; echo "top-mispredict: FAIL"; exit 1; \
	  fi; \
	done; \
	echo "top-mispredict: PASS"
TOP_TESTS += top-mispredict

# The same runs against the 2-cycle restart target, which fails every run that
# misses it. A run whose probe never judged the target fails as well.
RESTART_JOBS = $(foreach p,$(RECOVER_PROGS),$(call tb_job,top-restart,default,$(p),$(p), \
	$(TB_CLEAN) +mispredict=25 +measure_restart=1 +restart_target=2 +seed=4))
.PHONY: top-restart
top-restart: $(RECOVER_NEEDS)
	@$(call tb_execute,top-restart,$(RESTART_JOBS),$(RECOVER_PROGS))
	@for run in $(RECOVER_PROGS); do \
	  if ! grep -q ': restart target of 2 cycles met$$' $(BUILD)/tb_logs/top-restart/$$run.log; then \
	    echo "top-restart: $$run has no judged restart"; echo "top-restart: FAIL"; exit 1; \
	  fi; \
	done; \
	echo "top-restart: PASS"
RECOVER_KNOWN_FAIL := top-restart
TB_REASON_top-restart := the first correct-path micro-op reaches rename 4 cycles after the branch executes
