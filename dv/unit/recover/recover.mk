# Recovery unit test

RECOVER_SOURCES := rtl/fl_pkg.sv rtl/fl_ckpt.sv rtl/fl_recover.sv dv/unit/recover/tb_recover.sv
RECOVER_CHECKPOINTS := 16 5 2
RECOVER_SEEDS := 1 2

.PHONY: test-recover
test-recover: $(addprefix test-recover-,$(RECOVER_CHECKPOINTS))
	@echo "recover: all checkpoint counts passed"

# One build per checkpoint count, each run on fixed seeds
define recover_config
.PHONY: test-recover-$(1)
test-recover-$(1):
	@echo "recover: building NUM_CHECKPOINTS $(1)"
	$$(call verilate,recover_$(1),tb_recover,$$(RECOVER_SOURCES),-GNUM_CHECKPOINTS=$(1))
	@set -e; for seed in $$(RECOVER_SEEDS); do \
		echo "recover: NUM_CHECKPOINTS $(1) seed $$$$seed"; \
		$$(BUILD)/recover_$(1)/Vrecover_$(1) $$(SIM_RUN_FLAGS) +verilator+seed+$$$$seed; \
	done
endef
$(foreach count,$(RECOVER_CHECKPOINTS),$(eval $(call recover_config,$(count))))

UNIT_TESTS += test-recover
