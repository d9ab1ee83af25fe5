# Rename and free list unit test

RENAME_SOURCES := rtl/fl_pkg.sv rtl/fl_freelist.sv rtl/fl_map_table.sv rtl/fl_busy_table.sv \
	rtl/fl_rename_group.sv rtl/fl_rename.sv \
	rtl/fl_ckpt.sv dv/unit/rename/tb_rename.sv
RENAME_SEEDS := 1 2

# Subset sizes, each with the scheduler, load queue and store queue depths and the checkpoint
# count it runs at
RENAME_CONFIGS := 40:28:64:48:16 41:8:16:12:2 44:28:64:48:5 88:28:64:48:16 100:28:16:12:16 \
	128:32:64:48:2

.PHONY: test-rename
test-rename: $(foreach config,$(RENAME_CONFIGS),test-rename-$(firstword $(subst :, ,$(config))))
	@echo "rename: all subset sizes passed"

# One build per subset size, each run on fixed seeds
define rename_config
.PHONY: test-rename-$(1)
test-rename-$(1):
	@echo "rename: building SUBSET_SIZE $(1), SCHED_DEPTH $(2), LQ_DEPTH $(3), SQ_DEPTH $(4)," \
		"NUM_CHECKPOINTS $(5)"
	$$(call verilate,rename_$(1),tb_rename,$$(RENAME_SOURCES) $$(COVER_RENAME_SOURCES),-GSUBSET_SIZE=$(1) -GSCHED_DEPTH=$(2) \
		-GLQ_DEPTH=$(3) -GSQ_DEPTH=$(4) -GNUM_CHECKPOINTS=$(5))
	@set -e; for seed in $$(RENAME_SEEDS); do \
		echo "rename: SUBSET_SIZE $(1) seed $$$$seed"; \
		$$(BUILD)/rename_$(1)/Vrename_$(1) $$(SIM_RUN_FLAGS) +verilator+seed+$$$$seed; \
	done
endef
rename_field = $(word $(2),$(subst :, ,$(1)))
$(foreach config,$(RENAME_CONFIGS),$(eval $(call rename_config,$(call rename_field,$(config),1),$(call rename_field,$(config),2),$(call rename_field,$(config),3),$(call rename_field,$(config),4),$(call rename_field,$(config),5))))

UNIT_TESTS += test-rename
