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
