# Reorder buffer unit test

ROB_SOURCES := rtl/fl_pkg.sv dv/unit/fl_unit_pkg.sv rtl/fl_ram_1r1w.sv $(MACRO_MODEL_FILES) rtl/fl_rob_status.sv rtl/fl_rob_payload.sv rtl/fl_rob_dispatch.sv rtl/fl_rob_exception.sv \
	rtl/fl_rob_commit.sv rtl/fl_rob_pointers.sv rtl/fl_rob.sv dv/unit/rob/tb_rob.sv
ROB_SEEDS := 1 2 3

.PHONY: test-rob
test-rob:
	$(call verilate,rob,tb_rob,$(ROB_SOURCES) $(COVER_ROB_SOURCES),)
	@for seed in $(ROB_SEEDS); do \
		echo "rob: seed $$seed"; \
		$(BUILD)/rob/Vrob $(SIM_RUN_FLAGS) +verilator+seed+$$seed || exit 1; \
	done
	@echo "rob: dispatch without an allocation, expecting the assertion"
	@if $(BUILD)/rob/Vrob $(SIM_RUN_FLAGS) +dispatch_unallocated > $(BUILD)/rob/unallocated.log 2>&1; then \
		cat $(BUILD)/rob/unallocated.log; echo "rob: the run passed, so the assertion is missing"; exit 1; \
	fi
	@grep -q "fl_rob_pointers: dispatch without an allocation" $(BUILD)/rob/unallocated.log || \
		{ cat $(BUILD)/rob/unallocated.log; echo "rob: the run failed without the dispatch assertion"; exit 1; }
	@echo "rob: dispatch assertion fired as expected"

UNIT_TESTS += test-rob
