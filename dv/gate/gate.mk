# Gate-level runs of the synthesized netlist

GATE_WORK = $(BUILD)/gate
GATE_LIBERTY_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBERTY = $(addprefix $(GATE_LIBERTY_DIR)/asap7sc7p5t_,AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz \
	OA_RVT_TT_nldm_211120.lib.gz SIMPLE_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib)
GATE_CELLS = $(GATE_WORK)/asap7_cells.v
GATE_CLOCK_GATE = dv/gate/asap7_clock_gate.v
GATE_PACKAGES := $(filter %_pkg.sv,$(RTL_FILES))

# Icarus cannot read the LSU package, and the reset testbenches need only the main one
GATE_RESET_PACKAGES := rtl/fl_pkg.sv

# Simulation models of the RAM macros that a netlist instantiates, the ROB's in the whole back end
GATE_MACRO_MODELS ?=
gate-sim-build gate-reset: GATE_MACRO_MODELS = $(MACRO_MODEL_FILES)

# Netlist of the back end from make synth, or of one unit from make synth-unit
gate_netlist = $(if $(filter $(SYNTH_TOP),$(1)),$(SYNTH_NETLIST),$(SYNTH_WORK)/orfs/results/asap7/$(1)/base/1_2_yosys.v)
gate_synth_goal = $(if $(filter $(SYNTH_TOP),$(1)),synth-netlist,synth-unit-netlist UNIT=$(1))

# Synthesize a top, then check that its netlist is there
define gate_need_netlist
	@test -n "$(FLOW_HOME)" || { echo "$(1): FAIL: FLOW_HOME is not set"; exit 1; }
	@$(MAKE) --no-print-directory $(call gate_synth_goal,$(2))
	@test -s $(call gate_netlist,$(2)) || { echo "$(1): FAIL: no netlist of $(2)"; exit 1; }
endef

# Cap the address space of each simulator process. A run that needs more stops at the cap
# with an allocation error, because on the shared machine it would otherwise swap out every
# other job. Raise GATE_MEMORY_GB on a larger host.
GATE_MEMORY_GB ?= 8
GATE_LIMIT = prlimit --as=$(shell echo $$(( $(GATE_MEMORY_GB) * 1024 * 1024 * 1024 ))) --

# Write one model per cell from the functions in the Liberty files. The clock gate has no
# function there and keeps its own model.
$(GATE_CELLS): $(GATE_LIBERTY)
	@mkdir -p $(GATE_WORK)
	@echo "gate: writing the ASAP7 cell models from their Liberty files"
	@yosys -q -l $(GATE_WORK)/asap7_cells.log -p "$(foreach lib,$(GATE_LIBERTY),read_liberty -ignore_miss_func $(lib);) \
		opt_clean -purge; write_verilog -noattr $@.tmp" > /dev/null || { echo "gate: FAIL: Liberty models"; exit 1; }
	@mv $@.tmp $@

# Put each cell's function in place of its instance, which saves a scope and the port nets
# of every cell. Verilator gets continuous assignments and keeps the flop instances, and
# Icarus gets one UDP per cell, flops included.
# $(call gate_inline,TARGET,TOP,OUTPUT,OPTIONS)
define gate_inline
	@echo "$(1): putting the cell functions into the $(2) netlist"
	@mkdir -p $(GATE_WORK)
	@python3 dv/gate/inline_cells.py --label $(1) --models $(GATE_CELLS) --netlist $(call gate_netlist,$(2)) \
		--out $(3) $(4)
endef

.PHONY: gate gate-sim gate-reset gate-csr gate-reset-csr

# Whole back end: one top-level program and the reset from X
gate: gate-sim gate-reset
	@echo "gate: PASS: the fl_backend netlist runs its program and leaves reset known"

# The top-level testbench on the netlist. The probes and the read check that are bound
# into the RTL read internal signals, so they are left out. The netlist is the default build and has no
# parameters, so the testbench's size overrides, all at their defaults, are dropped.
GATE_SIM_NETLIST = $(GATE_WORK)/fl_backend-assign.v
GATE_UNIT_DIR = $(GATE_WORK)/fl_backend-units
GATE_LIB_DIR = $(abspath $(BUILD))/gate_units
GATE_UNITS = $(shell cat $(GATE_UNIT_DIR)/units.txt 2> /dev/null)
GATE_TB_SOURCES = $(GATE_PACKAGES) $(GATE_UNIT_DIR)/fl_backend.v $(GATE_CELLS) $(GATE_CLOCK_GATE) $(GATE_MACRO_MODELS) \
	$(foreach unit,$(GATE_UNITS),$(GATE_LIB_DIR)/$(unit)/$(unit).sv $(GATE_LIB_DIR)/$(unit)/lib$(unit).a) \
	$(filter-out $(RTL_FILES) $(TB_BOUND_SOURCES),$(TB_SOURCES))
GATE_PROGRAM := mem_ldst
GATE_SIM_JOBS = $(call tb_job,gate-sim,gate,$(GATE_PROGRAM),$(GATE_PROGRAM),$(TB_STRESS) +seed=1)

# Build the whole netlist without coverage, which would count only cell-model lines, and
# without C++ optimization, to keep the compile of 1.8 million cells small
BUILD_OPT_gate := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
GATE_UNIT_FLAGS = --cc -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique --output-groups 0

gate-sim: $(PROG_DIR)/$(GATE_PROGRAM).hex $(PROG_DIR)/$(GATE_PROGRAM).trace $(GATE_CELLS)
	$(call gate_need_netlist,gate-sim,fl_backend)
	@$(MAKE) --no-print-directory $(GATE_UNIT_DIR)/units.txt
	@echo "gate-sim: building the units of the netlist as libraries"
	@start=$$(date +%s); \
		$(MAKE) --no-print-directory gate-sim-units || { echo "gate-sim: FAIL: unit build after $$(( $$(date +%s) - start )) s"; exit 1; }; \
		echo "gate-sim: units built in $$(( $$(date +%s) - start )) s"
	@echo "gate-sim: building the top-level testbench on the fl_backend netlist"
	@start=$$(date +%s); \
		$(MAKE) --no-print-directory gate-sim-build || { echo "gate-sim: FAIL: build after $$(( $$(date +%s) - start )) s"; exit 1; }; \
		echo "gate-sim: built in $$(( $$(date +%s) - start )) s"
	@$(call tb_execute,gate-sim,$(GATE_SIM_JOBS),$(GATE_PROGRAM))

# Split the netlist by unit, because Verilator needs more than the memory cap to elaborate it
# whole. Each unit is then verilated alone into a library, and the top-level build links them.
$(GATE_UNIT_DIR)/units.txt: $(call gate_netlist,fl_backend) $(GATE_CELLS) dv/gate/inline_cells.py
	@rm -rf $(GATE_UNIT_DIR)
	@mkdir -p $(GATE_UNIT_DIR)
	$(call gate_inline,gate-sim,fl_backend,$(GATE_SIM_NETLIST),--split fl_backend:$(GATE_UNIT_DIR))

.PHONY: gate-sim-units gate-sim-build
gate-sim-units: $(foreach unit,$(GATE_UNITS),$(GATE_LIB_DIR)/$(unit).built)

$(GATE_LIB_DIR)/%.built: $(GATE_UNIT_DIR)/units.txt
	@rm -rf $(GATE_LIB_DIR)/$*
	@mkdir -p $(GATE_LIB_DIR)/$*
	@echo "gate-sim: unit $* started"
	@start=$$(date +%s); \
		$(GATE_LIMIT) $(VERILATOR) $(GATE_UNIT_FLAGS) --lib-create $* --top-module $* --Mdir $(GATE_LIB_DIR)/$* \
		$(GATE_UNIT_DIR)/$*.v $(GATE_CELLS) $(GATE_CLOCK_GATE) $(MACRO_MODEL_FILES) > $(GATE_LIB_DIR)/$*/build.log 2>&1 \
		&& $(MAKE) -C $(GATE_LIB_DIR)/$* -f V$*.mk $(BUILD_OPT_gate) >> $(GATE_LIB_DIR)/$*/build.log 2>&1 \
		|| { tail -20 $(GATE_LIB_DIR)/$*/build.log; echo "gate-sim: FAIL: unit $* after $$(( $$(date +%s) - start )) s"; exit 1; }; \
		echo "gate-sim: unit $* built in $$(( $$(date +%s) - start )) s"
	@touch $@

gate-sim-build: SIM_FLAGS := $(filter-out --coverage-line --coverage-user,$(SIM_FLAGS))
gate-sim-build: VERILATOR := $(GATE_LIMIT) $(VERILATOR)
gate-sim-build:
	$(call verilate,tb_gate,tb_top,$(GATE_TB_SOURCES),-Wno-PINNOTFOUND,gate)

# Reset from X in Icarus, with every cell a UDP tabulated from its Liberty function
# $(call gate_reset_run,TARGET,TOP,TESTBENCH)
define gate_reset_run
	$(call gate_inline,$(1),$(2),$(GATE_WORK)/$(2)-udp.v,--primitives $(GATE_WORK)/$(2)-udp-cells.v)
	@echo "$(1): compiling the $(2) netlist in Icarus"
	@start=$$(date +%s); \
		$(GATE_LIMIT) iverilog -g2012 -o $(GATE_WORK)/$(1).vvp $(GATE_RESET_PACKAGES) $(GATE_WORK)/$(2)-udp.v \
		$(GATE_WORK)/$(2)-udp-cells.v $(GATE_CLOCK_GATE) $(GATE_MACRO_MODELS) $(3) > $(GATE_WORK)/$(1)-build.txt 2>&1 \
		|| { tail -20 $(GATE_WORK)/$(1)-build.txt; \
		echo "$(1): FAIL: Icarus build after $$(( $$(date +%s) - start )) s, memory cap $(GATE_MEMORY_GB) GB"; exit 1; }; \
		echo "$(1): compiled in $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); \
		$(GATE_LIMIT) vvp -n $(GATE_WORK)/$(1).vvp > $(GATE_WORK)/$(1).txt 2>&1; status=$$?; \
		grep '^gate-reset' $(GATE_WORK)/$(1).txt | sed 's/^gate-reset/$(1)/'; \
		echo "$(1): simulated in $$(( $$(date +%s) - start )) s"; \
		if [ $$status -ne 0 ] || ! grep -q '^gate-reset: PASS' $(GATE_WORK)/$(1).txt; then \
			tail -5 $(GATE_WORK)/$(1).txt; echo "$(1): FAIL: $(2) netlist, log in $(GATE_WORK)/$(1).txt"; exit 1; fi
endef

gate-reset: $(GATE_CELLS)
	$(call gate_need_netlist,gate-reset,fl_backend)
	$(call gate_reset_run,gate-reset,fl_backend,dv/gate/tb_gate_reset_backend.sv)

# The CSR unit alone: its own test and the reset from X on its netlist
gate-csr: VERILATOR := $(GATE_LIMIT) $(VERILATOR)
gate-csr: $(GATE_CELLS)
	$(call gate_need_netlist,gate-csr,fl_csr)
	$(call gate_inline,gate-csr,fl_csr,$(GATE_WORK)/fl_csr-assign.v)
	@echo "gate-csr: building the CSR unit test on the fl_csr netlist"
	$(call verilate,gate_csr,tb_csr,rtl/fl_pkg.sv $(GATE_WORK)/fl_csr-assign.v $(GATE_CELLS) $(GATE_CLOCK_GATE) \
		dv/unit/csr/tb_csr.sv)
	@for seed in $(CSR_SEEDS); do \
		echo "gate-csr: seed $$seed"; \
		$(GATE_LIMIT) $(BUILD)/gate_csr/Vgate_csr $(SIM_RUN_FLAGS) +verilator+seed+$$seed || exit 1; \
	done
	@echo "gate-csr: PASS: the fl_csr netlist passes its unit test on $(words $(CSR_SEEDS)) seeds"

gate-reset-csr: $(GATE_CELLS)
	$(call gate_need_netlist,gate-reset-csr,fl_csr)
	$(call gate_reset_run,gate-reset-csr,fl_csr,dv/gate/tb_gate_reset_csr.sv)
