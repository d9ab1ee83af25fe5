# Steering unit test

STEER_SOURCES := rtl/fl_pkg.sv rtl/fl_steer_bias.sv rtl/fl_steer.sv dv/unit/steer/tb_steer.sv
STEER_SEEDS := 1 2 3 4

$(BUILD)/tb_steer/Vtb_steer: $(STEER_SOURCES) dv/unit/steer/steer.mk
	$(call verilate,tb_steer,tb_steer,$(STEER_SOURCES),)

.PHONY: test-steer
test-steer: $(BUILD)/tb_steer/Vtb_steer
	@for seed in $(STEER_SEEDS); do \
		echo "test-steer: seed $$seed"; \
		$(BUILD)/tb_steer/Vtb_steer $(SIM_RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done

UNIT_TESTS += test-steer
