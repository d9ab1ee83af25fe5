# Test programs and the reference-model self-test

BUILD ?= build
PROG_DIR := $(BUILD)/progs
CASE_DIR := dv/tests/cases
SCRIPT_DIR := dv/scripts

RISCV_CC ?= riscv64-unknown-elf-gcc
QEMU_RISCV ?= qemu-riscv64
VERILATOR ?= verilator
PYTHON ?= python3

# Relaxation would reach data through gp, which the programs never set
PROG_CFLAGS := -march=rv64imac_zicsr_zba_zbb -mabi=lp64 -nostdlib -nostartfiles -static \
  -Ttext=0x10000 -Wl,--no-relax

# Programs that QEMU runs in user mode, and programs that start from reset in M mode
QEMU_PROGS := alu_smoke chain_local chain_cross one_subset dyadic_same swap_forms \
  muldiv_pairs ipc_kernel unbalance_kernel c_mix \
  $(sort $(basename $(notdir $(wildcard $(CASE_DIR)/mem_*.S $(CASE_DIR)/lsu_*.S))))
MACHINE_PROGS := priv_trap
RAND_SEEDS := 1 2 3 4 5 6
RAND_COUNT := 3000
RAND_PROGS := $(addprefix rand_alu_,$(RAND_SEEDS))

# Random mixed programs with memory accesses. Even seeds are compressed.
RAND_MIX_SEEDS := 1 2 3 4 5 6 7 8
RAND_MIX_COUNT := 1500
RAND_MIX_PROGS := $(addprefix rand_mix_,$(RAND_MIX_SEEDS))

# Random memory-ordering programs, every access within 64 bytes around a page
# boundary, so that accesses overlap in part and split across doublewords and pages
RAND_ORDER_SEEDS := 1 2 3 4 5 6
RAND_ORDER_COUNT := 600
RAND_ORDER_PROGS := $(addprefix rand_order_,$(RAND_ORDER_SEEDS))
GOLDEN_PROGS := $(QEMU_PROGS) $(RAND_PROGS) $(RAND_MIX_PROGS) $(RAND_ORDER_PROGS)

PROG_HEX := $(foreach p,$(GOLDEN_PROGS) $(MACHINE_PROGS),$(PROG_DIR)/$(p).hex)
PROG_TRACES := $(foreach p,$(GOLDEN_PROGS),$(PROG_DIR)/$(p).trace)

.PHONY: progs refmodel-test

progs: $(PROG_HEX) $(PROG_TRACES)

$(PROG_DIR)/rand_alu_%.S: $(SCRIPT_DIR)/gen_alu.py
	@mkdir -p $(@D)
	$(PYTHON) $< --seed $* --count $(RAND_COUNT) -o $@

$(PROG_DIR)/rand_mix_%.S: $(SCRIPT_DIR)/gen_rand.py $(SCRIPT_DIR)/gen_alu.py
	@mkdir -p $(@D)
	$(PYTHON) $< --seed $* --count $(RAND_MIX_COUNT) $(if $(filter %0 %2 %4 %6 %8,$*),--rvc) -o $@

$(PROG_DIR)/rand_order_%.S: $(SCRIPT_DIR)/gen_rand.py $(SCRIPT_DIR)/gen_alu.py
	@mkdir -p $(@D)
	$(PYTHON) $< --seed $* --count $(RAND_ORDER_COUNT) --window 64 --misaligned 0.35 -o $@

$(PROG_DIR)/%.elf: $(CASE_DIR)/%.S
	@mkdir -p $(@D)
	$(RISCV_CC) $(PROG_CFLAGS) $< -o $@

$(PROG_DIR)/%.elf: $(PROG_DIR)/%.S
	$(RISCV_CC) $(PROG_CFLAGS) $< -o $@

# Checks, handlers and page tables that the machine-mode programs share
$(patsubst $(CASE_DIR)/%.S,$(PROG_DIR)/%.elf,$(wildcard $(CASE_DIR)/*.S $(CASE_DIR)/fault/*.S)): $(CASE_DIR)/trap.inc

$(PROG_DIR)/%.hex: $(PROG_DIR)/%.elf $(SCRIPT_DIR)/elf2hex.py
	$(PYTHON) $(SCRIPT_DIR)/elf2hex.py $< $@

$(PROG_DIR)/%.trace: $(PROG_DIR)/%.elf $(SCRIPT_DIR)/qemu_trace.py $(SCRIPT_DIR)/elf2hex.py
	$(PYTHON) $(SCRIPT_DIR)/qemu_trace.py $< $@ $(QEMU_RISCV)

.SECONDARY: $(foreach p,$(RAND_PROGS) $(RAND_MIX_PROGS) $(RAND_ORDER_PROGS),$(PROG_DIR)/$(p).S) \
  $(foreach p,$(GOLDEN_PROGS) $(MACHINE_PROGS),$(PROG_DIR)/$(p).elf)

REFMODEL_SIM := $(BUILD)/refmodel_tb/Vrefmodel_tb
REFMODEL_SRCS := dv/model/fl_ref_model.sv dv/model/tb_ref_model.sv

$(REFMODEL_SIM): $(REFMODEL_SRCS)
	$(call verilate,refmodel_tb,tb_ref_model,$(REFMODEL_SRCS),)

# Compare with every golden trace, then run the self-checking programs and the directed cases
refmodel-test: $(REFMODEL_SIM) progs
	@passed=0; failed=0; \
	for p in $(GOLDEN_PROGS); do \
	  if $(REFMODEL_SIM) $(SIM_RUN_FLAGS) +verilator+quiet +name=$$p +hex=$(PROG_DIR)/$$p.hex \
	      +trace=$(PROG_DIR)/$$p.trace; \
	  then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	for p in $(MACHINE_PROGS); do \
	  if $(REFMODEL_SIM) $(SIM_RUN_FLAGS) +verilator+quiet +name=$$p +hex=$(PROG_DIR)/$$p.hex; \
	  then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	if $(REFMODEL_SIM) $(SIM_RUN_FLAGS) +verilator+quiet +name=directed +directed; \
	then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	echo "refmodel-test: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
UNIT_TESTS += refmodel-test
