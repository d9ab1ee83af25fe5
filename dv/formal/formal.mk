# Formal proofs and the formal wrappers under random stimulus

FORMAL_DIR := dv/formal
FORMAL_OUT := $(BUILD)/formal
SBY ?= sby
FORMAL_SEEDS := 1 2

FORMAL_RENAME_SOURCES := rtl/fl_pkg.sv rtl/fl_freelist.sv rtl/fl_map_table.sv rtl/fl_busy_table.sv \
	rtl/fl_rename_group.sv rtl/fl_rename.sv \
	$(FORMAL_DIR)/fv_pkg.sv $(FORMAL_DIR)/fv_rename_env.sv $(FORMAL_DIR)/fv_rename.sv
FORMAL_SCHED_SOURCES := rtl/fl_pkg.sv rtl/fl_wakeup.sv rtl/fl_sched_select.sv rtl/fl_sched_payload_slice.sv rtl/fl_sched_payload.sv \
	rtl/fl_sched_dispatch.sv rtl/fl_sched_state.sv rtl/fl_sched.sv \
	$(FORMAL_DIR)/fv_pkg.sv $(FORMAL_DIR)/fv_sched.sv
FORMAL_TAGS_SOURCES := rtl/fl_pkg.sv rtl/fl_lsu_pkg.sv rtl/fl_lsu_tags.sv \
	$(FORMAL_DIR)/fv_pkg.sv $(FORMAL_DIR)/fv_lsu_tags.sv
FORMAL_OWNER_SOURCES := rtl/fl_pkg.sv rtl/fl_freelist.sv rtl/fl_map_table.sv rtl/fl_busy_table.sv \
	rtl/fl_rename_group.sv rtl/fl_rename.sv \
	$(FORMAL_DIR)/fv_pkg.sv $(FORMAL_DIR)/fv_rename_env.sv $(FORMAL_DIR)/fv_owner.sv
FORMAL_FREELIST_SOURCES := rtl/fl_pkg.sv rtl/fl_freelist.sv $(FORMAL_DIR)/fv_freelist.sv
FORMAL_ROB_SOURCES := rtl/fl_pkg.sv rtl/fl_ram_1r1w.sv $(MACRO_MODEL_FILES) rtl/fl_rob_status.sv rtl/fl_rob_payload.sv \
	rtl/fl_rob_dispatch.sv rtl/fl_rob_exception.sv rtl/fl_rob_commit.sv rtl/fl_rob_pointers.sv rtl/fl_rob.sv \
	$(FORMAL_DIR)/fv_pkg.sv $(FORMAL_DIR)/fv_rob.sv

# Proof tasks of each .sby file
FORMAL_RENAME_TASKS := conserve40 conserve41 count40 count41 map40 map41
FORMAL_SCHED_TASKS := progress
FORMAL_TAGS_TASKS := pool
FORMAL_ROB_TASKS := commit
FORMAL_FREELIST_TASKS := ring40 ring41 ring44
FORMAL_OWNER_TASKS := induct40

.PHONY: formal-rename formal-sched formal-lsu-tags formal-rob formal-sim-rename formal-sim-owner formal-sim-sched \
	formal-sim-lsu-tags formal-sim-rob formal-freelist formal-sim-freelist formal-owner

formal-rename: $(addprefix formal-rename-,$(FORMAL_RENAME_TASKS))
	@echo "formal: rename proofs passed"

formal-sched: $(addprefix formal-sched-,$(FORMAL_SCHED_TASKS))
	@echo "formal: scheduler proofs passed"

formal-lsu-tags: $(addprefix formal-lsu_tags-,$(FORMAL_TAGS_TASKS))
	@echo "formal: cache tag pool proofs passed"

formal-freelist: $(addprefix formal-freelist-,$(FORMAL_FREELIST_TASKS))
	@echo "formal: free list proofs passed"

formal-rob: $(addprefix formal-rob-,$(FORMAL_ROB_TASKS))
	@echo "formal: reorder buffer proofs passed"

formal-owner: $(addprefix formal-owner-,$(FORMAL_OWNER_TASKS))
	@echo "formal: rename ownership proofs passed"

# Run one proof task. SymbiYosys returns non-zero on a failed or unfinished proof.
# Each task gets its own work folder with -d, because tasks run with --prefix share one status
# database, and a task started with -f deletes it while another task of the file is using it.
define formal_task
.PHONY: formal-$(1)-$(2)
formal-$(1)-$(2):
	@mkdir -p $$(FORMAL_OUT)
	@echo "formal: proving $(1) $(2)"
	@$$(SBY) -f -d $$(FORMAL_OUT)/$(1)_$(2) $$(FORMAL_DIR)/fv_$(1).sby $(2) > $$(FORMAL_OUT)/$(1)_$(2).log 2>&1 \
		|| { tail -20 $$(FORMAL_OUT)/$(1)_$(2).log; echo "formal: $(1) $(2) FAILED"; exit 1; }
	@grep -E "summary: (Elapsed clock|engine_0)|DONE" $$(FORMAL_OUT)/$(1)_$(2).log | sed 's/^SBY [0-9:]* //'
endef
$(foreach task,$(FORMAL_RENAME_TASKS),$(eval $(call formal_task,rename,$(task))))
$(foreach task,$(FORMAL_SCHED_TASKS),$(eval $(call formal_task,sched,$(task))))
$(foreach task,$(FORMAL_TAGS_TASKS),$(eval $(call formal_task,lsu_tags,$(task))))
$(foreach task,$(FORMAL_ROB_TASKS),$(eval $(call formal_task,rob,$(task))))
$(foreach task,$(FORMAL_FREELIST_TASKS),$(eval $(call formal_task,freelist,$(task))))
$(foreach task,$(FORMAL_OWNER_TASKS),$(eval $(call formal_task,owner,$(task))))

# Random simulation of the wrappers, with the unit assertions and the concurrent forms of the
# checks enabled
formal-sim-rename: formal-sim-rename-40 formal-sim-rename-41

define formal_sim_rename
.PHONY: formal-sim-rename-$(1)
formal-sim-rename-$(1):
	@echo "formal-sim: building the rename wrapper, SUBSET_SIZE $(1)"
	$$(call verilate,formal_rename_$(1),fv_rename_sim,$$(FORMAL_RENAME_SOURCES) $$(FORMAL_DIR)/fv_rename_stim.sv $$(FORMAL_DIR)/fv_rename_sim.sv,-GSUBSET_SIZE=$(1))
	@set -e; for seed in $$(FORMAL_SEEDS); do \
		echo "formal-sim: rename SUBSET_SIZE $(1) seed $$$$seed"; \
		$$(BUILD)/formal_rename_$(1)/Vformal_rename_$(1) $$(SIM_RUN_FLAGS) +verilator+seed+$$$$seed; \
	done
endef
$(foreach size,40 41,$(eval $(call formal_sim_rename,$(size))))

formal-sim-owner: formal-sim-owner-40 formal-sim-owner-41

define formal_sim_owner
.PHONY: formal-sim-owner-$(1)
formal-sim-owner-$(1):
	@echo "formal-sim: building the rename ownership wrapper, SUBSET_SIZE $(1)"
	$$(call verilate,formal_owner_$(1),fv_owner_sim,$$(FORMAL_OWNER_SOURCES) $$(FORMAL_DIR)/fv_rename_stim.sv $$(FORMAL_DIR)/fv_owner_sim.sv,-GSUBSET_SIZE=$(1))
	@set -e; for seed in $$(FORMAL_SEEDS); do \
		echo "formal-sim: rename ownership SUBSET_SIZE $(1) seed $$$$seed"; \
		$$(BUILD)/formal_owner_$(1)/Vformal_owner_$(1) $$(SIM_RUN_FLAGS) +verilator+seed+$$$$seed; \
	done
endef
$(foreach size,40 41,$(eval $(call formal_sim_owner,$(size))))

formal-sim-freelist: formal-sim-freelist-40 formal-sim-freelist-41 formal-sim-freelist-44

define formal_sim_freelist
.PHONY: formal-sim-freelist-$(1)
formal-sim-freelist-$(1):
	@echo "formal-sim: building the free list wrapper, SUBSET_SIZE $(1)"
	$$(call verilate,formal_freelist_$(1),fv_freelist_sim,$$(FORMAL_FREELIST_SOURCES) $$(FORMAL_DIR)/fv_freelist_sim.sv,-GSUBSET_SIZE=$(1))
	@set -e; for seed in $$(FORMAL_SEEDS); do \
		echo "formal-sim: free list SUBSET_SIZE $(1) seed $$$$seed"; \
		$$(BUILD)/formal_freelist_$(1)/Vformal_freelist_$(1) $$(SIM_RUN_FLAGS) +verilator+seed+$$$$seed; \
	done
endef
$(foreach size,40 41 44,$(eval $(call formal_sim_freelist,$(size))))

formal-sim-sched:
	@echo "formal-sim: building the scheduler wrapper"
	$(call verilate,formal_sched,fv_sched_sim,$(FORMAL_SCHED_SOURCES) $(FORMAL_DIR)/fv_sched_sim.sv,)
	@set -e; for seed in $(FORMAL_SEEDS); do \
		echo "formal-sim: scheduler seed $$seed"; \
		$(BUILD)/formal_sched/Vformal_sched $(SIM_RUN_FLAGS) +verilator+seed+$$seed; \
	done

formal-sim-lsu-tags:
	@echo "formal-sim: building the cache tag pool wrapper"
	$(call verilate,formal_lsu_tags,fv_lsu_tags_sim,$(FORMAL_TAGS_SOURCES) $(FORMAL_DIR)/fv_lsu_tags_sim.sv,)
	@set -e; for seed in $(FORMAL_SEEDS); do \
		echo "formal-sim: cache tag pool seed $$seed"; \
		$(BUILD)/formal_lsu_tags/Vformal_lsu_tags $(SIM_RUN_FLAGS) +verilator+seed+$$seed; \
	done

formal-sim-rob:
	@echo "formal-sim: building the reorder buffer wrapper"
	$(call verilate,formal_rob,fv_rob_sim,$(FORMAL_ROB_SOURCES) $(FORMAL_DIR)/fv_rob_sim.sv,)
	@set -e; for seed in $(FORMAL_SEEDS); do \
		echo "formal-sim: reorder buffer seed $$seed"; \
		$(BUILD)/formal_rob/Vformal_rob $(SIM_RUN_FLAGS) +verilator+seed+$$seed; \
	done

# The wrappers under random stimulus run in make test, so that every check also runs as a
# concurrent assertion in CI
UNIT_TESTS += formal-sim-rename formal-sim-owner formal-sim-sched formal-sim-lsu-tags formal-sim-rob formal-sim-freelist
FORMAL_TESTS += formal-rename formal-sched formal-lsu-tags formal-rob

# Miter of an original and a faulty load queue status module, for planted-fault rows. MITER_GOLD
# names the original file, and the faulty one is the tree's own. Both copies are renamed apart in
# a staging folder per task, where SymbiYosys runs, because one elaboration must see both of them.
MITER_GOLD ?= rtl/fl_lq_status.sv
MITER_LQ_STATUS_SRC := $(FORMAL_OUT)/lq_status_miter_src
MITER_LQ_STATUS_TASKS := depth16 depth64

.PHONY: formal-miter-lq-status

formal-miter-lq-status: $(addprefix formal-miter-lq-status-,$(MITER_LQ_STATUS_TASKS))
	@echo "formal: load queue status miter proved"

define formal_miter_lq_status
.PHONY: formal-miter-lq-status-$(1)
formal-miter-lq-status-$(1):
	@rm -rf $$(MITER_LQ_STATUS_SRC)_$(1) && mkdir -p $$(MITER_LQ_STATUS_SRC)_$(1)
	@echo "formal: staging $$(MITER_GOLD) as the original and rtl/fl_lq_status.sv as the faulty copy"
	@sed 's/^module fl_lq_status$$$$/module fv_lq_status_gold/' $$(MITER_GOLD) > $$(MITER_LQ_STATUS_SRC)_$(1)/fv_lq_status_gold.sv
	@sed 's/^module fl_lq_status$$$$/module fv_lq_status_gate/' rtl/fl_lq_status.sv > $$(MITER_LQ_STATUS_SRC)_$(1)/fv_lq_status_gate.sv
	@cp rtl/fl_pkg.sv rtl/fl_lsu_pkg.sv $$(FORMAL_DIR)/fv_pkg.sv $$(FORMAL_DIR)/fv_proof_check.sv \
		$$(FORMAL_DIR)/fv_lq_status_miter.sv $$(FORMAL_DIR)/fv_lq_status_miter_proof.sv \
		$$(FORMAL_DIR)/fv_lq_status_miter.sby $$(MITER_LQ_STATUS_SRC)_$(1)
	@echo "formal: proving lq_status_miter $(1)"
	@cd $$(MITER_LQ_STATUS_SRC)_$(1) && \
		$$(SBY) -f -d $$(abspath $$(FORMAL_OUT))/lq_status_miter_$(1) fv_lq_status_miter.sby $(1) \
		> $$(abspath $$(FORMAL_OUT))/lq_status_miter_$(1).log 2>&1 \
		|| { tail -20 $$(abspath $$(FORMAL_OUT))/lq_status_miter_$(1).log; echo "formal: lq_status_miter $(1) FAILED"; exit 1; }
	@grep -E "summary: (Elapsed clock|engine_0)|DONE" $$(FORMAL_OUT)/lq_status_miter_$(1).log | sed 's/^SBY [0-9:]* //'
endef
$(foreach task,$(MITER_LQ_STATUS_TASKS),$(eval $(call formal_miter_lq_status,$(task))))
