# Top-level tests of branch recovery, traps, CSRs and interrupts

# This file is read before tb.mk, so prerequisites name the testbench builds
# and programs directly. Recipes use the run helpers of tb.mk.
priv_bin = $(BUILD)/tb_$(1)/Vtb_$(1)
priv_needs = $(foreach config,$(1),$(call priv_bin,$(config))) \
	$(foreach p,$(2),$(PROG_DIR)/$(p).hex $(if $(filter $(p),$(MACHINE_PROGS)),,$(PROG_DIR)/$(p).trace)) \
	$(foreach p,$(3),$(PROG_DIR)/$(p).mp)

# Programs that start from reset in M mode and check themselves
PRIV_MACHINE_PROGS := priv_exc priv_csr priv_mem_exc irq_timer irq_nested irq_deleg corner_irq_fault \
	corner_irq_wfi corner_irq_atomic sfence_remap sfence_drain csr_counter_rmw csr_counter_forms csr_mip_rmw \
	csr_irq_replace
PRIV_RAND_SEEDS := 1 2 3 4 5 6
PRIV_RAND_PROGS := $(addprefix priv_rand_,$(PRIV_RAND_SEEDS))
MACHINE_PROGS += $(PRIV_MACHINE_PROGS) $(PRIV_RAND_PROGS)

# Programs that QEMU runs in user mode
PRIV_USER_PROGS := br_nested br_kill_write br_jalr br_ckpt corner_pick corner_sc_wrong_path corner_sc_late_store
BR_RAND_SEEDS := 1 2 3 4 5 6 7 8
BR_RAND_PROGS := $(addprefix br_rand_,$(BR_RAND_SEEDS))
.SECONDARY: $(foreach p,$(PRIV_MACHINE_PROGS) $(PRIV_USER_PROGS) $(BR_RAND_PROGS) $(PRIV_RAND_PROGS) \
	priv_trap,$(PROG_DIR)/$(p).elf) $(foreach p,$(BR_RAND_PROGS) $(PRIV_RAND_PROGS),$(PROG_DIR)/$(p).S)

# Random branchy programs
$(PROG_DIR)/br_rand_%.S: $(SCRIPT_DIR)/gen_branch.py $(SCRIPT_DIR)/gen_alu.py
	@mkdir -p $(@D)
	$(PYTHON) $< --seed $* -o $@

# Random machine-mode programs with CSR accesses, traps and interrupts
$(PROG_DIR)/priv_rand_%.S: $(SCRIPT_DIR)/gen_priv.py $(SCRIPT_DIR)/gen_alu.py
	@mkdir -p $(@D)
	$(PYTHON) $< --seed $* -o $@

# Branches at mp_ labels are always mispredicted
$(PROG_DIR)/%.mp: $(PROG_DIR)/%.elf
	$(patsubst %gcc,%nm,$(RISCV_CC)) $< | awk '$$3 ~ /^mp_/ {print $$1}' > $@
	@test -s $@ || { echo "priv: $< has no mp_ label"; exit 1; }

# The reference model on the user-mode programs of this file. refmodel-test
# runs every program of MACHINE_PROGS, so it needs their images as well.
PRIV_REF_USER := $(PRIV_USER_PROGS) $(BR_RAND_PROGS)
refmodel-test: $(foreach p,$(PRIV_MACHINE_PROGS) $(PRIV_RAND_PROGS),$(PROG_DIR)/$(p).hex)
.PHONY: refmodel-priv
refmodel-priv: $(REFMODEL_SIM) $(foreach p,$(PRIV_REF_USER),$(PROG_DIR)/$(p).hex $(PROG_DIR)/$(p).trace)
	@passed=0; failed=0; \
	for p in $(PRIV_REF_USER); do \
	  if $(REFMODEL_SIM) $(SIM_RUN_FLAGS) +verilator+quiet +name=$$p +hex=$(PROG_DIR)/$$p.hex \
	      +trace=$(PROG_DIR)/$$p.trace; \
	  then passed=$$((passed + 1)); else failed=$$((failed + 1)); echo "refmodel-priv: $$p failed"; fi; \
	done; \
	echo "refmodel-priv: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
UNIT_TESTS += refmodel-priv

# Stimulus of the recovery tests: a stressed front end and cache, and
# wrong-path branches that go the other way some of the time
BR_STRESS = $(TB_STRESS) +wrong_flip=20
priv_list = +mispredict_list=$(PROG_DIR)/$(1).mp

# Random mispredict rates over random branchy programs and the branchy cases
BR_RAND_RATES := 5 10 25 50 75 100 15 35
BR_RAND_JOBS = $(foreach n,$(BR_RAND_SEEDS),$(call tb_job,top-br-rand,default,br_rand_$(n),br_rand_$(n), \
	$(BR_STRESS) +mispredict=$(word $(n),$(BR_RAND_RATES)) +mispredict_min=1 +seed=$(n))) \
	$(foreach p,c_mix chain_local,$(call tb_job,top-br-rand,default,$(p),$(p), \
	  $(BR_STRESS) +mispredict=30 +mispredict_min=1 +seed=9))
.PHONY: top-br-rand
top-br-rand: $(call priv_needs,default,$(BR_RAND_PROGS) c_mix chain_local)
	@$(call tb_execute,top-br-rand,$(BR_RAND_JOBS),$(BR_RAND_PROGS) c_mix chain_local)

# Nested, back-to-back and same-cycle mispredicts, also with two checkpoints. Each run must
# see mispredicts on two clusters in one cycle, in half of the 240 rounds at 16 checkpoints and
# in one round of eight at 2, and the ROB refilled 1, 2 and 3 cycles after a drain in one
# round of eight each.
BR_NESTED_RUNS := nested_1 nested_2 nested_3 nested_s40d8
BR_NESTED_EVENTS := +rob_refill1_min=30 +rob_refill2_min=30 +rob_refill3_min=30
BR_NESTED_JOBS = \
	$(call tb_job,top-br-nested,default,nested_1,br_nested,$(BR_STRESS) $(call priv_list,br_nested) \
	  +mispredict_min=100 $(BR_NESTED_EVENTS) +mispredict_pair_min=120 +seed=1) \
	$(call tb_job,top-br-nested,default,nested_2,br_nested,$(TB_CLEAN) $(call priv_list,br_nested) \
	  +wrong_flip=60 +mispredict_min=100 $(BR_NESTED_EVENTS) +mispredict_pair_min=120 +seed=2) \
	$(call tb_job,top-br-nested,default,nested_3,br_nested,+mispredict=50 +wrong_flip=50 \
	  +mispredict_min=100 $(BR_NESTED_EVENTS) +mispredict_pair_min=120 +seed=3 $(BR_STRESS) \
	  $(call priv_list,br_nested)) \
	$(call tb_job,top-br-nested,s40d8,nested_s40d8,br_nested,$(BR_STRESS) \
	  $(call priv_list,br_nested) +mispredict_min=100 $(BR_NESTED_EVENTS) +mispredict_pair_min=30 +seed=4)
.PHONY: top-br-nested
top-br-nested: $(call priv_needs,default s40d8,br_nested,br_nested)
	@$(call tb_execute,top-br-nested,$(BR_NESTED_JOBS),$(BR_NESTED_RUNS))

# Wrong-path writes on other clusters in the cycle of their mispredicted branch, whose
# registers the correct path takes again at once, also with two checkpoints and subset size 40
BR_KILL_WRITE_RUNS := kill_write_clean kill_write_stress kill_write_flip kill_write_s40d8
BR_KILL_WRITE_MIN = $(call priv_list,br_kill_write) +mispredict_min=1000 +kill_write_min=1000 \
	+kill_write_reuse_min=1000
BR_KILL_WRITE_JOBS = \
	$(call tb_job,top-br-kill-write,default,kill_write_clean,br_kill_write,$(TB_CLEAN) \
	  $(BR_KILL_WRITE_MIN) +seed=1) \
	$(call tb_job,top-br-kill-write,default,kill_write_stress,br_kill_write,$(BR_STRESS) \
	  $(BR_KILL_WRITE_MIN) +seed=2) \
	$(call tb_job,top-br-kill-write,default,kill_write_flip,br_kill_write,$(TB_CLEAN) +wrong_flip=50 \
	  $(BR_KILL_WRITE_MIN) +seed=3) \
	$(call tb_job,top-br-kill-write,s40d8,kill_write_s40d8,br_kill_write,$(BR_STRESS) \
	  $(BR_KILL_WRITE_MIN) +seed=4)
.PHONY: top-br-kill-write
top-br-kill-write: $(call priv_needs,default s40d8,br_kill_write,br_kill_write)
	@$(call tb_execute,top-br-kill-write,$(BR_KILL_WRITE_JOBS),$(BR_KILL_WRITE_RUNS))

# JALR through tables and returns, with wrong targets
BR_JALR_RUNS := jalr_1 jalr_2
BR_JALR_JOBS = \
	$(call tb_job,top-br-jalr,default,jalr_1,br_jalr,$(BR_STRESS) $(call priv_list,br_jalr) \
	  +mispredict_min=50 +seed=1) \
	$(call tb_job,top-br-jalr,default,jalr_2,br_jalr,$(TB_CLEAN) +mispredict=40 +wrong_flip=40 \
	  +mispredict_min=50 +seed=2)
.PHONY: top-br-jalr
top-br-jalr: $(call priv_needs,default,br_jalr,br_jalr)
	@$(call tb_execute,top-br-jalr,$(BR_JALR_JOBS),$(BR_JALR_RUNS))

# Rename stalled on checkpoints, at 16 and at 2
BR_CKPT_RUNS := ckpt_default ckpt_s40d8
BR_CKPT_JOBS = \
	$(call tb_job,top-br-ckpt,default,ckpt_default,br_ckpt,$(TB_CLEAN) $(call priv_list,br_ckpt) \
	  +mispredict=10 +mispredict_min=20 +seed=1) \
	$(call tb_job,top-br-ckpt,s40d8,ckpt_s40d8,br_ckpt,$(BR_STRESS) $(call priv_list,br_ckpt) \
	  +mispredict=10 +mispredict_min=20 +seed=2)
.PHONY: top-br-ckpt
top-br-ckpt: $(call priv_needs,default s40d8,br_ckpt,br_ckpt)
	@$(call tb_execute,top-br-ckpt,$(BR_CKPT_JOBS),$(BR_CKPT_RUNS))

# A mispredict in the group whose writers empty a free-list window
CORNER_PICK_RUNS := pick_default pick_s40d8 pick_s41
CORNER_PICK_JOBS = \
	$(call tb_job,top-corner-pick,default,pick_default,corner_pick,$(TB_CLEAN) \
	  $(call priv_list,corner_pick) +mispredict_min=64 +seed=1) \
	$(call tb_job,top-corner-pick,s40d8,pick_s40d8,corner_pick,$(BR_STRESS) \
	  $(call priv_list,corner_pick) +mispredict_min=64 +seed=2) \
	$(call tb_job,top-corner-pick,s41,pick_s41,corner_pick,$(TB_CLEAN) \
	  $(call priv_list,corner_pick) +mispredict_min=64 +seed=3)
.PHONY: top-corner-pick
top-corner-pick: $(call priv_needs,default s40d8 s41,corner_pick,corner_pick)
	@$(call tb_execute,top-corner-pick,$(CORNER_PICK_JOBS),$(CORNER_PICK_RUNS))

# Machine-mode programs: exceptions, CSR rules, delegation and returns
PRIV_PROGS := priv_trap priv_exc priv_csr
PRIV_JOBS = $(foreach p,$(PRIV_PROGS),$(call tb_job,top-priv,default,$(p),$(p), \
	$(TB_STRESS) +mispredict=10 +fe_diverge_ok=1 +seed=5))
.PHONY: top-priv
top-priv: $(call priv_needs,default,$(PRIV_PROGS))
	@$(call tb_execute,top-priv,$(PRIV_JOBS),$(PRIV_PROGS))

# Misaligned atomics, which trap, and misaligned loads and stores, which do not
PRIV_MEM_JOBS = $(call tb_job,top-priv-mem,default,priv_mem_exc,priv_mem_exc,$(TB_STRESS) \
	+fe_diverge_ok=1 +seed=5)
.PHONY: top-priv-mem
top-priv-mem: $(call priv_needs,default,priv_mem_exc)
	@$(call tb_execute,top-priv-mem,$(PRIV_MEM_JOBS),priv_mem_exc)

# Random machine-mode programs, checked against the reference model at every commit
PRIV_RAND_JOBS = $(foreach n,$(PRIV_RAND_SEEDS),$(call tb_job,top-priv-rand,default,priv_rand_$(n), \
	priv_rand_$(n),$(TB_STRESS) +mispredict=10 +fe_diverge_ok=1 +seed=$(n)))
.PHONY: top-priv-rand
top-priv-rand: $(call priv_needs,default,$(PRIV_RAND_PROGS))
	@$(call tb_execute,top-priv-rand,$(PRIV_RAND_JOBS),$(PRIV_RAND_PROGS))

# Interrupt programs with handlers, lines driven by the programs' doorbells
IRQ_PROGS := irq_timer irq_nested irq_deleg
IRQ_RUNS := $(IRQ_PROGS) irq_timer_reset
IRQ_JOBS = $(foreach p,$(IRQ_PROGS),$(call tb_job,top-irq,default,$(p),$(p), \
	$(TB_STRESS) +mispredict=10 +fe_diverge_ok=1 +seed=6)) \
	$(call tb_job,top-irq,default,irq_timer_reset,irq_timer,$(TB_STRESS) +fe_diverge_ok=1 \
	  +reset_at=400 +seed=7)
.PHONY: top-irq
top-irq: $(call priv_needs,default,$(IRQ_PROGS))
	@$(call tb_execute,top-irq,$(IRQ_JOBS),$(IRQ_RUNS))

# An interrupt on the cycle the oldest instruction faults, and against a
# woken WFI
CORNER_IRQ_PROGS := corner_irq_fault corner_irq_wfi
CORNER_IRQ_JOBS = $(foreach p,$(CORNER_IRQ_PROGS),$(call tb_job,top-corner-irq,default,$(p),$(p), \
	$(TB_CLEAN) +fe_diverge_ok=1 +seed=7))
.PHONY: top-corner-irq
top-corner-irq: $(call priv_needs,default,$(CORNER_IRQ_PROGS))
	@$(call tb_execute,top-corner-irq,$(CORNER_IRQ_JOBS),$(CORNER_IRQ_PROGS))

# An interrupt against a sent AMO and a sent SC
CORNER_ATOMIC_JOBS = $(call tb_job,top-corner-irq-atomic,default,corner_irq_atomic,corner_irq_atomic, \
	+fe_bubble=0 +fe_partial=0 +dc_miss=20 +dc_stall=10 +fe_diverge_ok=1 +seed=9)
.PHONY: top-corner-irq-atomic
top-corner-irq-atomic: $(call priv_needs,default,corner_irq_atomic)
	@$(call tb_execute,top-corner-irq-atomic,$(CORNER_ATOMIC_JOBS),corner_irq_atomic)

# An SC after a wrong-path store to its reservation, with the store running
# before the LR and, in corner_sc_late_store, after it
CORNER_SC_PROGS := corner_sc_wrong_path corner_sc_late_store
CORNER_SC_JOBS = $(foreach p,$(CORNER_SC_PROGS),$(call tb_job,top-corner-sc,default,$(p),$(p), \
	$(BR_STRESS) $(call priv_list,$(p)) +mispredict_min=32 +seed=8))
.PHONY: top-corner-sc
top-corner-sc: $(call priv_needs,default,$(CORNER_SC_PROGS),$(CORNER_SC_PROGS))
	@$(call tb_execute,top-corner-sc,$(CORNER_SC_JOBS),$(CORNER_SC_PROGS))

# The DTLB walks the Sv39 table that the SFENCE.VMA programs build at
# 0x80000, also in their own case targets
SFENCE_WALK := +tlb_walk=1
TB_CASE_ARGS_sfence_remap := $(SFENCE_WALK)
TB_CASE_ARGS_sfence_drain := $(SFENCE_WALK)

# Remapping with SFENCE.VMA, on a clean run, a busy cache, a mispredicting front
# end, and a reset once the program runs in S mode with leaves in the DTLB
SFENCE_REMAP_RUNS := remap_clean remap_stress remap_mispredict remap_reset
SFENCE_REMAP_JOBS = \
	$(call tb_job,top-sfence-remap,default,remap_clean,sfence_remap,$(TB_CLEAN) $(SFENCE_WALK)) \
	$(call tb_job,top-sfence-remap,default,remap_stress,sfence_remap,$(SFENCE_WALK) +tlb_miss=20 \
	  $(TB_STRESS) +seed=2) \
	$(call tb_job,top-sfence-remap,default,remap_mispredict,sfence_remap,$(BR_STRESS) $(SFENCE_WALK) \
	  +mispredict=30 +seed=3) \
	$(call tb_job,top-sfence-remap,default,remap_reset,sfence_remap,$(TB_STRESS) $(SFENCE_WALK) \
	  +reset_at=1150 +seed=7)
.PHONY: top-sfence-remap
top-sfence-remap: $(call priv_needs,default,sfence_remap)
	@$(call tb_execute,top-sfence-remap,$(SFENCE_REMAP_JOBS),$(SFENCE_REMAP_RUNS))

# SFENCE.VMA at the ROB head behind stores that the cache is slow to take and
# answer, and behind stores answered at once. Page k of the program's younger pages is touched only after its
# k-th SFENCE.VMA, and every SFENCE.VMA must find stores still unwritten.
SFENCE_DRAIN_RUNS := lsu_sfence_drain lsu_sfence_drain_banks lsu_sfence_drain_hit
SFENCE_DRAIN_ARGS = $(SFENCE_WALK) +sfence_check=1 +sfence_younger_page=$$YOUNGER_PAGE +sfence_younger_pages=8 \
	+sfence_min_waits=8
SFENCE_DRAIN_JOBS = \
	$(call tb_job,top-sfence-drain,default,lsu_sfence_drain,sfence_drain,$(SFENCE_DRAIN_ARGS) \
	  +fe_bubble=0 +dc_stall=30 +dc_miss=60 +dc_miss_latency=80 +seed=4) \
	$(call tb_job,top-sfence-drain,default,lsu_sfence_drain_banks,sfence_drain,$(SFENCE_DRAIN_ARGS) \
	  +dc_banks=1 +dc_miss=40 +dc_miss_latency=60 $(TB_STRESS) +seed=5) \
	$(call tb_job,top-sfence-drain,default,lsu_sfence_drain_hit,sfence_drain,$(SFENCE_DRAIN_ARGS) \
	  $(TB_CLEAN) +seed=6)
.PHONY: top-sfence-drain
top-sfence-drain: $(call priv_needs,default,sfence_drain)
	@YOUNGER_PAGE=$(call tb_fault_page,sfence_drain,younger); export YOUNGER_PAGE; \
	$(call tb_execute,top-sfence-drain,$(SFENCE_DRAIN_JOBS),$(SFENCE_DRAIN_RUNS))

# Counter set and clear across carries, clean, stressed and at the smallest sizes.
# The program branches on mcycle, so the front end's path model may part from it.
TB_CASE_ARGS_csr_counter_rmw := +fe_diverge_ok=1
CSR_RMW_RUNS := csr_rmw_clean csr_rmw_stress csr_rmw_s40d8
CSR_RMW_JOBS = \
	$(call tb_job,top-csr-rmw,default,csr_rmw_clean,csr_counter_rmw,$(TB_CLEAN) +fe_diverge_ok=1 +seed=1) \
	$(call tb_job,top-csr-rmw,default,csr_rmw_stress,csr_counter_rmw,$(TB_STRESS) +mispredict=10 \
	  +fe_diverge_ok=1 +seed=2) \
	$(call tb_job,top-csr-rmw,s40d8,csr_rmw_s40d8,csr_counter_rmw,$(TB_STRESS) +fe_diverge_ok=1 +seed=3)
.PHONY: top-csr-rmw
top-csr-rmw: $(call priv_needs,default s40d8,csr_counter_rmw)
	@$(call tb_execute,top-csr-rmw,$(CSR_RMW_JOBS),$(CSR_RMW_RUNS))

# Every access form on minstret and mcycle, and on cycle, instret and
# hpmcounter3 in M, S and U mode, and CSR writes on mispredicted paths,
# clean, stressed and at the smallest sizes
TB_CASE_ARGS_csr_counter_forms := +fe_diverge_ok=1
CSR_FORMS_RUNS := csr_forms_clean csr_forms_stress csr_forms_s40d8
CSR_FORMS_LIST = $(call priv_list,csr_counter_forms) +mispredict_min=16
CSR_FORMS_JOBS = \
	$(call tb_job,top-csr-forms,default,csr_forms_clean,csr_counter_forms,$(TB_CLEAN) $(CSR_FORMS_LIST) \
	  +fe_diverge_ok=1 +seed=1) \
	$(call tb_job,top-csr-forms,default,csr_forms_stress,csr_counter_forms,$(TB_STRESS) +mispredict=10 \
	  $(CSR_FORMS_LIST) +fe_diverge_ok=1 +seed=2) \
	$(call tb_job,top-csr-forms,s40d8,csr_forms_s40d8,csr_counter_forms,$(TB_STRESS) $(CSR_FORMS_LIST) \
	  +fe_diverge_ok=1 +seed=3)
.PHONY: top-csr-forms
top-csr-forms: $(call priv_needs,default s40d8,csr_counter_forms,csr_counter_forms)
	@$(call tb_execute,top-csr-forms,$(CSR_FORMS_JOBS),$(CSR_FORMS_RUNS))

# Every access form on mip and sip while the doorbell moves all four lines
# 0 to 47 cycles after it, clean, stressed and at the smallest sizes
TB_CASE_ARGS_csr_mip_rmw := +fe_diverge_ok=1
CSR_MIP_RUNS := csr_mip_clean csr_mip_stress csr_mip_s40d8
CSR_MIP_JOBS = \
	$(call tb_job,top-csr-mip,default,csr_mip_clean,csr_mip_rmw,$(TB_CLEAN) +fe_diverge_ok=1 +seed=1) \
	$(call tb_job,top-csr-mip,default,csr_mip_stress,csr_mip_rmw,$(TB_STRESS) +mispredict=10 \
	  +fe_diverge_ok=1 +seed=2) \
	$(call tb_job,top-csr-mip,s40d8,csr_mip_s40d8,csr_mip_rmw,$(TB_STRESS) +fe_diverge_ok=1 +seed=3)
.PHONY: top-csr-mip
top-csr-mip: $(call priv_needs,default s40d8,csr_mip_rmw)
	@$(call tb_execute,top-csr-mip,$(CSR_MIP_JOBS),$(CSR_MIP_RUNS))

# Writing accesses to mip, minstret and mcycle that a timer interrupt takes
# the place of, clean, stressed and at the smallest sizes
TB_CASE_ARGS_csr_irq_replace := +fe_diverge_ok=1
CSR_REPLACE_RUNS := csr_replace_clean csr_replace_stress csr_replace_s40d8
CSR_REPLACE_JOBS = \
	$(call tb_job,top-csr-irq-replace,default,csr_replace_clean,csr_irq_replace,$(TB_CLEAN) +fe_diverge_ok=1 \
	  +seed=1) \
	$(call tb_job,top-csr-irq-replace,default,csr_replace_stress,csr_irq_replace,$(TB_STRESS) \
	  +mispredict=10 +fe_diverge_ok=1 +seed=2) \
	$(call tb_job,top-csr-irq-replace,s40d8,csr_replace_s40d8,csr_irq_replace,$(TB_STRESS) \
	  +fe_diverge_ok=1 +seed=3)
.PHONY: top-csr-irq-replace
top-csr-irq-replace: $(call priv_needs,default s40d8,csr_irq_replace)
	@$(call tb_execute,top-csr-irq-replace,$(CSR_REPLACE_JOBS),$(CSR_REPLACE_RUNS))

# Targets in make test
TOP_TESTS += top-br-rand top-br-nested top-br-kill-write top-br-jalr top-br-ckpt top-corner-pick top-priv top-priv-rand \
	top-irq top-corner-irq top-priv-mem top-corner-sc top-corner-irq-atomic top-sfence-remap top-sfence-drain \
	top-csr-rmw top-csr-forms top-csr-mip top-csr-irq-replace

# Expected failures, reported by test-known through tb.mk
PRIV_CASE_KNOWN_FAIL :=
PRIV_KNOWN_FAIL :=
