# Top-level tests of load answers, faults and waiting loads against kills

# This file is read before tb.mk, so prerequisites name the testbench builds
# and programs through the helpers of priv.mk and fault.mk, and recipes use
# the run helpers of tb.mk and lsu.mk.
.SECONDARY: $(foreach p,lsu_resp_kill br_mask_loads fault/fault_causes,$(PROG_DIR)/$(p).elf)

# Error, page-fault and access-fault pages of a program, each found from its
# own symbol: $(call fault_pages,TEST,PROGRAM)
fault_pages = ERROR_PAGE=$(call tb_fault_page,$(2),err_page); \
	FAULT_PAGE=$(call tb_fault_page,$(2),fault_page); \
	ACCESS_PAGE=$(call tb_fault_page,$(2),access_page); \
	test -n "$$ERROR_PAGE" -a -n "$$FAULT_PAGE" -a -n "$$ACCESS_PAGE" || \
	  { echo "$(1): the program lacks a fault page"; exit 1; }; \
	export ERROR_PAGE FAULT_PAGE ACCESS_PAGE

# Answers, errors and faults of wrong-path loads around their kill. The
# killed, error, page-fault and access-fault pages follow each other, so the
# kill pages take in all four. The all-hit run must see answers in the cycle
# before, of and after a kill, the latency runs late answers and errors that
# arrive once new loads hold the entries, and the batch run four answers in
# one cycle and the LSU's cover point of a dropped answer.
RESP_KILL_ARGS = +mispredict_list=$(PROG_DIR)/lsu_resp_kill.mp +mispredict_min=256 +kill_page=$$KILL_PAGE \
	+kill_pages=4 +dc_error_page=$$ERROR_PAGE +tlb_fault_page=$$FAULT_PAGE +tlb_access_fault_page=$$ACCESS_PAGE
RESP_KILL_RUNS := resp_hit resp_latency resp_batch resp_banks_1
RESP_KILL_JOBS = \
	$(call tb_job,top-lsu-resp-kill,default,resp_hit,lsu_resp_kill,+dc_hit_latency=1 $(TB_CLEAN) \
	  $(RESP_KILL_ARGS) +kill_before_min=50 +kill_same_min=45 +kill_after_min=35 +keep_same_min=110 \
	  +kill_error_min=55 +seed=201) \
	$(call tb_job,top-lsu-resp-kill,default,resp_latency,lsu_resp_kill,+dc_hit_latency=6 +dc_miss=40 \
	  +dc_miss_latency=60 $(TB_CLEAN) $(RESP_KILL_ARGS) +kill_same_min=6 +kill_error_min=40 +kill_reuse_min=70 \
	  +seed=202) \
	$(call lsu_cover_job,top-lsu-resp-kill,default,resp_batch,lsu_resp_kill,+dc_batch=8 +dc_hit_latency=1 \
	  $(TB_CLEAN) $(RESP_KILL_ARGS) +kill_same_min=45 +kill_reuse_min=90 +four_answers_min=900 +seed=203) \
	$(call tb_job,top-lsu-resp-kill,default,resp_banks_1,lsu_resp_kill,+dc_banks=1 $(TB_RAND_MEM_STRESS) \
	  $(RESP_KILL_ARGS) +kill_same_min=15 +kill_error_min=60 +kill_reuse_min=90 +seed=204)
.PHONY: top-lsu-resp-kill
top-lsu-resp-kill: $(call priv_needs,default,lsu_resp_kill,lsu_resp_kill)
	@$(call fault_pages,top-lsu-resp-kill,lsu_resp_kill); \
	KILL_PAGE=$(call tb_fault_page,lsu_resp_kill,killed); \
	test -n "$$KILL_PAGE" || { echo "top-lsu-resp-kill: the program has no killed"; exit 1; }; \
	export KILL_PAGE; echo "top-lsu-resp-kill: pages from $$KILL_PAGE are read on wrong paths only"; \
	$(call tb_execute,top-lsu-resp-kill,$(RESP_KILL_JOBS),$(RESP_KILL_RUNS)) && \
	{ $(call lsu_cover_min,top-lsu-resp-kill,resp_batch,lsu_result_dropped,100); } && \
	echo "top-lsu-resp-kill: the batch run dropped answers"

# Cause and address of every data fault of the DTLB and the cache, alone, in
# groups of one of each kind, and in the entries of killed faulting loads, on
# a stressed run, an all-hit cache, a cache that misses most accesses and
# one that answers in batches
FAULT_CAUSE_ARGS = +dc_error_page=$$ERROR_PAGE +tlb_fault_page=$$FAULT_PAGE \
	+tlb_access_fault_page=$$ACCESS_PAGE +mispredict_list=$(PROG_DIR)/fault/fault_causes.mp +mispredict_min=16
FAULT_CAUSE_RUNS := cause_stress cause_hit cause_miss cause_batch
FAULT_CAUSE_JOBS = \
	$(call fault_job,top-fault-causes,cause_stress,fault_causes,$(TB_STRESS) +mispredict=10 $(FAULT_CAUSE_ARGS) \
	  +seed=211) \
	$(call fault_job,top-fault-causes,cause_hit,fault_causes,+dc_hit_latency=1 $(TB_CLEAN) $(FAULT_CAUSE_ARGS) \
	  +seed=212) \
	$(call fault_job,top-fault-causes,cause_miss,fault_causes,+dc_miss=60 +dc_miss_latency=40 +dc_hit_latency=4 \
	  $(TB_CLEAN) $(FAULT_CAUSE_ARGS) +seed=213) \
	$(call fault_job,top-fault-causes,cause_batch,fault_causes,+dc_batch=4 +dc_hit_latency=1 $(TB_CLEAN) \
	  $(FAULT_CAUSE_ARGS) +seed=214)
.PHONY: top-fault-causes
top-fault-causes: $(call fault_needs,fault_causes,fault_causes)
	@$(call fault_pages,top-fault-causes,fault/fault_causes); \
	echo "top-fault-causes: error page $$ERROR_PAGE, page fault $$FAULT_PAGE, access fault $$ACCESS_PAGE"; \
	$(call tb_execute,top-fault-causes,$(FAULT_CAUSE_JOBS),$(FAULT_CAUSE_RUNS))

# Loads that wait in the schedulers while older branches resolve correctly and
# younger ones mispredict, at 16 checkpoints and at 2 with 8 scheduler
# entries. No lookup of the dead page may come, the loads of the wait page
# must go only after two mispredicts, and kills must take checkpoints that a
# correct branch freed shortly before.
MASK_ARGS = $(call priv_list,br_mask_loads) +mispredict_min=256 +tlb_dead_page=$$DEAD_PAGE \
	+wait_page=$$WAIT_PAGE
MASK_RUNS := mask_clean mask_stress mask_s40d8
MASK_JOBS = \
	$(call tb_job,top-br-mask-loads,default,mask_clean,br_mask_loads,$(TB_CLEAN) $(MASK_ARGS) \
	  +wait_kills_min=50 +kill_reused_min=70 +seed=221) \
	$(call tb_job,top-br-mask-loads,default,mask_stress,br_mask_loads,$(BR_STRESS) +mispredict=10 $(MASK_ARGS) \
	  +wait_kills_min=50 +kill_reused_min=70 +seed=222) \
	$(call tb_job,top-br-mask-loads,s40d8,mask_s40d8,br_mask_loads,$(TB_CLEAN) $(MASK_ARGS) \
	  +wait_kills_min=20 +kill_reused_min=40 +seed=223)
.PHONY: top-br-mask-loads
top-br-mask-loads: $(call priv_needs,default s40d8,br_mask_loads,br_mask_loads)
	@DEAD_PAGE=$(call tb_fault_page,br_mask_loads,dead_data); \
	WAIT_PAGE=$(call tb_fault_page,br_mask_loads,wait_data); \
	export DEAD_PAGE WAIT_PAGE; echo "top-br-mask-loads: page $$DEAD_PAGE is never looked up"; \
	$(call tb_execute,top-br-mask-loads,$(MASK_JOBS),$(MASK_RUNS))

# The user-mode program of the branch test, also run by the reference model against QEMU
PRIV_REF_USER += br_mask_loads
refmodel-priv: $(PROG_DIR)/br_mask_loads.hex $(PROG_DIR)/br_mask_loads.trace

# Targets of this file in make test, less those on the known-fail list
RESOLVE_KNOWN_FAIL :=
RESOLVE_TESTS := top-lsu-resp-kill top-fault-causes top-br-mask-loads
TOP_TESTS += $(filter-out $(RESOLVE_KNOWN_FAIL),$(RESOLVE_TESTS))
