# CSR and trap unit test

CSR_SOURCES := rtl/fl_pkg.sv rtl/fl_csr.sv dv/unit/csr/tb_csr.sv
CSR_SEEDS := 1 2 3

.PHONY: test-csr
test-csr:
	$(call verilate,csr,tb_csr,$(CSR_SOURCES),)
	@for seed in $(CSR_SEEDS); do \
		echo "test-csr: seed $$seed"; \
		$(BUILD)/csr/Vcsr $(SIM_RUN_FLAGS) +verilator+seed+$$seed || exit 1; \
	done
	@echo "test-csr: all $(words $(CSR_SEEDS)) seeds passed"

UNIT_TESTS += test-csr
