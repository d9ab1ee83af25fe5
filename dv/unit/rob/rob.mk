# Reorder buffer unit test

ROB_SOURCES := rtl/fl_pkg.sv dv/unit/fl_unit_pkg.sv rtl/fl_ram_1r1w.sv $(MACRO_MODEL_FILES) rtl/fl_rob_status.sv rtl/fl_rob_payload.sv rtl/fl_rob_dispatch.sv rtl/fl_rob_exception.sv \
	rtl/fl_rob_commit.sv rtl/fl_rob.sv dv/unit/rob/tb_rob.sv
ROB_SEEDS := 1 2 3

.PHONY: test-rob
test-rob:
	$(call verilate,rob,tb_rob,$(ROB_SOURCES) $(COVER_ROB_SOURCES),)
	@for seed in $(ROB_SEEDS); do \
		echo "rob: seed $$seed"; \
		$(BUILD)/rob/Vrob $(SIM_RUN_FLAGS) +verilator+seed+$$seed || exit 1; \
	done

UNIT_TESTS += test-rob
