# ALU unit test

ALU_SOURCES := rtl/fl_pkg.sv rtl/fl_alu.sv rtl/fl_bru.sv dv/unit/alu/tb_alu.sv
ALU_SEEDS := 1 2

.PHONY: test-alu
test-alu:
	$(call verilate,alu,tb_alu,$(ALU_SOURCES),)
	@for seed in $(ALU_SEEDS); do \
		echo "test-alu: seed $$seed"; \
		$(BUILD)/alu/Valu $(SIM_RUN_FLAGS) +verilator+seed+$$seed || exit 1; \
	done

UNIT_TESTS += test-alu
