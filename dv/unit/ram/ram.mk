# RAM wrapper unit test

RAM_SOURCES := rtl/fl_ram_1r1w.sv $(MACRO_MODEL_FILES) dv/unit/ram/tb_ram.sv
RAM_SEEDS := 1 2

.PHONY: test-ram
test-ram:
	$(call verilate,ram,tb_ram,$(RAM_SOURCES),)
	@for seed in $(RAM_SEEDS); do \
		echo "test-ram: seed $$seed"; \
		$(BUILD)/ram/Vram $(SIM_RUN_FLAGS) +verilator+seed+$$seed || exit 1; \
	done

UNIT_TESTS += test-ram
