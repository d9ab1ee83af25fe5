# Top-level access faults

# This file is read before tb.mk, so prerequisites name the testbench build
# and programs directly. Recipes use the run helpers of tb.mk. The programs
# sit in their own folder because they pass only with the faults injected,
# which the per-case targets of tb.mk do not do.
FAULT_BIN = $(BUILD)/tb_default/Vtb_default
fault_needs = $(FAULT_BIN) \
	$(foreach p,$(1),$(PROG_DIR)/fault/$(p).hex) $(foreach p,$(2),$(PROG_DIR)/fault/$(p).mp)
FAULT_NM = $(patsubst %gcc,%nm,$(RISCV_CC))

# One run of a self-checking program: $(call fault_job,TEST,RUN,PROGRAM,PLUSARGS)
fault_job = 'echo "$(1): $(2) started"; \
	$(FAULT_BIN) $(SIM_RUN_FLAGS) +verilator+quiet +name=$(1)/$(2) +hex=$(PROG_DIR)/fault/$(3).hex \
	$(4) > $(BUILD)/tb_logs/$(1)/$(2).log 2>&1; echo $$? > $(BUILD)/tb_logs/$(1)/$(2).rc'

.SECONDARY: $(foreach p,fetch_access data_access split_access,$(PROG_DIR)/fault/$(p).elf)

# The front end answers the fetch of one instruction with an access fault,
# in M mode and delegated to S
FAULT_FETCH_ARGS = +fetch_fault_pc=$$FAULT_PC +fetch_fault_cause=1
FAULT_FETCH_RUNS := fetch_stress fetch_clean
FAULT_FETCH_JOBS = \
	$(call fault_job,top-fault-fetch,fetch_stress,fetch_access,$(TB_STRESS) +mispredict=10 \
	  $(FAULT_FETCH_ARGS) +seed=3) \
	$(call fault_job,top-fault-fetch,fetch_clean,fetch_access,$(TB_CLEAN) $(FAULT_FETCH_ARGS) +seed=4)
.PHONY: top-fault-fetch
top-fault-fetch: $(call fault_needs,fetch_access)
	@FAULT_PC=$$($(FAULT_NM) $(PROG_DIR)/fault/fetch_access.elf | \
	  awk '$$3 == "fetch_fault_site" {print $$1}'); \
	test -n "$$FAULT_PC" || { echo "top-fault-fetch: the program has no fetch_fault_site"; exit 1; }; \
	export FAULT_PC; echo "top-fault-fetch: fetch of $$FAULT_PC faults"; \
	$(call tb_execute,top-fault-fetch,$(FAULT_FETCH_JOBS),$(FAULT_FETCH_RUNS))

# The cache answers every access to one page with an error, on a busy cache,
# with fewer banks and with a clean one. Branches at mp_ labels send loads of
# the page down a wrong path.
FAULT_DATA_ARGS = +dc_error_page=$$ERROR_PAGE +mispredict_list=$(PROG_DIR)/fault/data_access.mp \
	+mispredict_min=1
FAULT_DATA_RUNS := data_stress data_busy data_clean
FAULT_DATA_JOBS = \
	$(call fault_job,top-fault-data,data_stress,data_access,$(TB_STRESS) +mispredict=10 \
	  $(FAULT_DATA_ARGS) +seed=5) \
	$(call fault_job,top-fault-data,data_busy,data_access,$(TB_RAND_MEM_STRESS) +dc_banks=2 \
	  $(FAULT_DATA_ARGS) +seed=6) \
	$(call fault_job,top-fault-data,data_clean,data_access,$(TB_CLEAN) $(FAULT_DATA_ARGS) +seed=7)
.PHONY: top-fault-data
top-fault-data: $(call fault_needs,data_access,data_access)
	@ERROR_PAGE=$(call tb_fault_page,fault/data_access,err_page); \
	test -n "$$ERROR_PAGE" || { echo "top-fault-data: the program has no err_page"; exit 1; }; \
	export ERROR_PAGE; echo "top-fault-data: page $$ERROR_PAGE answers with errors"; \
	$(call tb_execute,top-fault-data,$(FAULT_DATA_JOBS),$(FAULT_DATA_RUNS))

# Split loads at both edges of the error page and inside it
FAULT_SPLIT_JOBS = $(call fault_job,top-fault-split,split_stress,split_access,$(TB_STRESS) \
	+dc_error_page=$$ERROR_PAGE +seed=8)
.PHONY: top-fault-split
top-fault-split: $(call fault_needs,split_access)
	@ERROR_PAGE=$(call tb_fault_page,fault/split_access,err_page); \
	test -n "$$ERROR_PAGE" || { echo "top-fault-split: the program has no err_page"; exit 1; }; \
	export ERROR_PAGE; echo "top-fault-split: page $$ERROR_PAGE answers with errors"; \
	$(call tb_execute,top-fault-split,$(FAULT_SPLIT_JOBS),split_stress)

TOP_TESTS += top-fault-fetch top-fault-data top-fault-split
