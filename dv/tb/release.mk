# Top-level tests of the release test plan

# This file is read before tb.mk, so prerequisites name the testbench builds
# and programs through the helpers of priv.mk and fault.mk, and recipes use
# the run helpers of tb.mk.
.SECONDARY: $(foreach p,ckpt_clear_kill subset_fill csr_flush irq_priority drain_among_loads \
	fault/killed_fault,$(PROG_DIR)/$(p).elf)

# Checkpoint clears in the cycle of a younger mispredict and in the cycles
# before it, at 16 checkpoints and at 2
CKPT_CLEAR_ARGS = $(call priv_list,ckpt_clear_kill) +mispredict_min=192
CKPT_CLEAR_RUNS := clear_clean clear_stress clear_s40d8
CKPT_CLEAR_JOBS = \
	$(call tb_job,top-ckpt-clear-kill,default,clear_clean,ckpt_clear_kill,$(TB_CLEAN) \
	  $(CKPT_CLEAR_ARGS) +kill_clear_min=20 +kill_clear_near_min=150 +seed=1) \
	$(call tb_job,top-ckpt-clear-kill,default,clear_stress,ckpt_clear_kill,$(BR_STRESS) \
	  $(CKPT_CLEAR_ARGS) +kill_clear_min=20 +kill_clear_near_min=150 +seed=2) \
	$(call tb_job,top-ckpt-clear-kill,s40d8,clear_s40d8,ckpt_clear_kill,$(TB_CLEAN) \
	  $(CKPT_CLEAR_ARGS) +kill_clear_min=16 +kill_clear_near_min=120 +seed=3)
.PHONY: top-ckpt-clear-kill
top-ckpt-clear-kill: $(call priv_needs,default s40d8,ckpt_clear_kill,ckpt_clear_kill)
	@$(call tb_execute,top-ckpt-clear-kill,$(CKPT_CLEAR_JOBS),$(CKPT_CLEAR_RUNS))

# The user-mode programs of this file, also run by the reference model against QEMU
PRIV_REF_USER += ckpt_clear_kill subset_fill drain_among_loads
refmodel-priv: $(foreach p,ckpt_clear_kill subset_fill drain_among_loads,$(PROG_DIR)/$(p).hex $(PROG_DIR)/$(p).trace)

# A wrong-path access whose page fault completes before the kill, then a
# younger correct-path fault, on a stressed and on a clean run
KILLED_FAULT_ARGS = +tlb_fault_page=$$FAULT_PAGE +mispredict_list=$(PROG_DIR)/fault/killed_fault.mp \
	+mispredict_min=24 +killed_fault_min=24
KILLED_FAULT_RUNS := killed_stress killed_clean
KILLED_FAULT_JOBS = \
	$(call fault_job,top-killed-fault,killed_stress,killed_fault,$(TB_STRESS) $(KILLED_FAULT_ARGS) \
	  +seed=61) \
	$(call fault_job,top-killed-fault,killed_clean,killed_fault,$(TB_CLEAN) $(KILLED_FAULT_ARGS) +seed=62)
.PHONY: top-killed-fault
top-killed-fault: $(call fault_needs,killed_fault,killed_fault)
	@FAULT_PAGE=$(call tb_fault_page,fault/killed_fault,fault_page); \
	test -n "$$FAULT_PAGE" || { echo "top-killed-fault: the program has no fault_page"; exit 1; }; \
	export FAULT_PAGE; echo "top-killed-fault: page $$FAULT_PAGE faults in the DTLB"; \
	$(call tb_execute,top-killed-fault,$(KILLED_FAULT_JOBS),$(KILLED_FAULT_RUNS))

# Every retired write of satp, mstatus or sstatus flushes the DTLB in the next
# cycle. The CSR program writes them 176 times in every form, and the CSR,
# interrupt and remapping programs write them among other work.
MACHINE_PROGS += csr_flush
refmodel-test: $(PROG_DIR)/csr_flush.hex
CSR_FLUSH_CHECK := +csr_flush_check=1
TB_CASE_ARGS_csr_flush := $(CSR_FLUSH_CHECK) +csr_flush_min=176
CSR_FLUSH_RUNS := csr_mispredict csr_clean priv_csr irq_timer sfence_remap
CSR_FLUSH_JOBS = \
	$(call tb_job,top-csr-flush,default,csr_mispredict,csr_flush,$(TB_STRESS) $(CSR_FLUSH_CHECK) \
	  +csr_flush_min=176 +mispredict=20 +seed=71) \
	$(call tb_job,top-csr-flush,default,csr_clean,csr_flush,$(TB_CLEAN) $(CSR_FLUSH_CHECK) \
	  +csr_flush_min=176 +seed=72) \
	$(call tb_job,top-csr-flush,default,priv_csr,priv_csr,$(TB_STRESS) $(CSR_FLUSH_CHECK) \
	  +fe_diverge_ok=1 +seed=73) \
	$(call tb_job,top-csr-flush,default,irq_timer,irq_timer,$(TB_STRESS) $(CSR_FLUSH_CHECK) \
	  +fe_diverge_ok=1 +seed=74) \
	$(call tb_job,top-csr-flush,default,sfence_remap,sfence_remap,$(TB_STRESS) $(SFENCE_WALK) \
	  $(CSR_FLUSH_CHECK) +seed=75)
.PHONY: top-csr-flush
top-csr-flush: $(call priv_needs,default,csr_flush priv_csr irq_timer sfence_remap)
	@$(call tb_execute,top-csr-flush,$(CSR_FLUSH_JOBS),$(CSR_FLUSH_RUNS))

# All 31 registers mapped into one subset, at the default size, at 40
# registers per subset with the smallest queues, and with mispredicts
SUBSET_FILL_RUNS := fill_default fill_s40d8 fill_mispredict
SUBSET_FILL_JOBS = \
	$(call tb_job,top-subset-fill,default,fill_default,subset_fill,$(TB_STRESS) +one_subset_min=100 \
	  +seed=81) \
	$(call tb_job,top-subset-fill,s40d8,fill_s40d8,subset_fill,$(TB_STRESS) +one_subset_min=100 \
	  +seed=82) \
	$(call tb_job,top-subset-fill,default,fill_mispredict,subset_fill,$(BR_STRESS) +mispredict=30 \
	  +mispredict_min=1 +one_subset_min=100 +seed=83)
.PHONY: top-subset-fill
top-subset-fill: $(call priv_needs,default s40d8,subset_fill)
	@$(call tb_execute,top-subset-fill,$(SUBSET_FILL_JOBS),$(SUBSET_FILL_RUNS))

# Stores that commit in a stream of loads must drain beside them, on an all-hit
# cache answering in one cycle and on the stressed front end and cache
DRAIN_LOADS_RUNS := drain_hit drain_stress
DRAIN_LOADS_JOBS = \
	$(call tb_job,top-drain-loads,default,drain_hit,drain_among_loads,$(TB_CLEAN) +dc_hit_latency=1 \
	  +store_bound=64 +store_among_loads_min=60 +seed=91) \
	$(call tb_job,top-drain-loads,default,drain_stress,drain_among_loads,$(TB_STRESS) \
	  +store_bound=64 +store_among_loads_min=10 +seed=92)
.PHONY: top-drain-loads
top-drain-loads: $(call priv_needs,default,drain_among_loads)
	@$(call tb_execute,top-drain-loads,$(DRAIN_LOADS_JOBS),$(DRAIN_LOADS_RUNS))

# All six interrupts pending at once, taken in priority order. Branches read
# mip, so the front-end model may leave its path and wait for the commits.
MACHINE_PROGS += irq_priority
refmodel-test: $(PROG_DIR)/irq_priority.hex
TB_CASE_ARGS_irq_priority := +fe_diverge_ok=1
IRQ_PRIORITY_RUNS := priority_stress priority_clean
IRQ_PRIORITY_JOBS = \
	$(call tb_job,top-irq-priority,default,priority_stress,irq_priority,$(TB_STRESS) +mispredict=10 \
	  +fe_diverge_ok=1 +seed=101) \
	$(call tb_job,top-irq-priority,default,priority_clean,irq_priority,$(TB_CLEAN) +fe_diverge_ok=1 +seed=102)
.PHONY: top-irq-priority
top-irq-priority: $(call priv_needs,default,irq_priority)
	@$(call tb_execute,top-irq-priority,$(IRQ_PRIORITY_JOBS),$(IRQ_PRIORITY_RUNS))

TOP_TESTS += top-irq-priority top-drain-loads top-subset-fill top-ckpt-clear-kill top-killed-fault top-csr-flush

# Expected failures, reported by test-known through tb.mk
RELEASE_KNOWN_FAIL :=
