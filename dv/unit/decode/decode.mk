# Decode unit test

DECODE_SOURCES := rtl/fl_pkg.sv rtl/fl_decoder.sv rtl/fl_decode_queue.sv rtl/fl_decode_crack.sv rtl/fl_decode.sv \
	dv/unit/decode/tb_decode.sv
DECODE_SEEDS := 1 2 3

.PHONY: test-decode
test-decode:
	$(call verilate,tb_decode,tb_decode,$(DECODE_SOURCES),)
	@for seed in $(DECODE_SEEDS); do \
		echo "decode: seed $$seed"; \
		$(BUILD)/tb_decode/Vtb_decode $(SIM_RUN_FLAGS) +verilator+seed+$$seed || exit 1; \
	done

UNIT_TESTS += test-decode
