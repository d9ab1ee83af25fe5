# Gate-level runs of the synthesized netlist

GATE_WORK = $(BUILD)/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_COMB_MODELS = $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
	OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v)
GATE_SEQ_MODELS = $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v
GATE_PACKAGES := $(filter %_pkg.sv,$(RTL_FILES))

# Icarus cannot read the LSU package, and the reset testbenches need only the main one
GATE_RESET_PACKAGES := rtl/fl_pkg.sv

# Simulation models of the RAM macros that a netlist instantiates, the ROB's in the whole back end
GATE_MACRO_MODELS ?=
gate-sim gate-reset: GATE_MACRO_MODELS = $(MACRO_MODEL_FILES)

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

.PHONY: gate gate-sim gate-reset gate-csr gate-reset-csr

# Whole back end: one top-level program and the reset from X
gate: gate-sim gate-reset
	@echo "gate: PASS: the fl_backend netlist runs its program and leaves reset known"

# The top-level testbench on the netlist. The probe that is bound into the RTL reads
# internal signals, so it is left out. The netlist is the default build and has no
# parameters, so the testbench's size overrides, all at their defaults, are dropped.
GATE_TB_SOURCES = $(GATE_PACKAGES) $(call gate_netlist,fl_backend) $(GATE_COMB_MODELS) \
	dv/gate/asap7_seq_models.v $(GATE_MACRO_MODELS) \
	$(filter-out $(RTL_FILES) dv/tb/fl_tb_recover_probe.sv,$(TB_SOURCES))
GATE_PROGRAM := mem_ldst
GATE_SIM_JOBS = $(call tb_job,gate-sim,gate,$(GATE_PROGRAM),$(GATE_PROGRAM),$(TB_STRESS) +seed=1)

# Build the whole netlist without coverage, which would count only cell-model lines, and
# without C++ optimization, to keep the compile of 1.8 million cells small
BUILD_OPT_gate := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
gate-sim: SIM_FLAGS := $(filter-out --coverage-line --coverage-user,$(SIM_FLAGS))
gate-sim: VERILATOR := $(GATE_LIMIT) $(VERILATOR)

gate-sim: $(PROG_DIR)/$(GATE_PROGRAM).hex $(PROG_DIR)/$(GATE_PROGRAM).trace
	$(call gate_need_netlist,gate-sim,fl_backend)
	@echo "gate-sim: building the top-level testbench on the fl_backend netlist"
	$(call verilate,tb_gate,tb_top,$(GATE_TB_SOURCES),-Wno-PINNOTFOUND -Wno-SPECIFYIGN,gate)
	@$(call tb_execute,gate-sim,$(GATE_SIM_JOBS),$(GATE_PROGRAM))

# Reset from X in Icarus, with the library's own flop models
# $(call gate_reset_run,TARGET,TOP,TESTBENCH)
define gate_reset_run
	@mkdir -p $(GATE_WORK)
	@echo "$(1): compiling the $(2) netlist with the ASAP7 cell models"
	@start=$$(date +%s); \
		$(GATE_LIMIT) iverilog -g2012 -o $(GATE_WORK)/$(1).vvp $(GATE_RESET_PACKAGES) $(call gate_netlist,$(2)) $(GATE_COMB_MODELS) \
		$(GATE_SEQ_MODELS) $(GATE_MACRO_MODELS) $(3) > $(GATE_WORK)/$(1)-build.txt 2>&1 \
		|| { grep -v '^.*: sorry: ifnone' $(GATE_WORK)/$(1)-build.txt | tail -20; \
		echo "$(1): FAIL: Icarus build after $$(( $$(date +%s) - start )) s, memory cap $(GATE_MEMORY_GB) GB"; exit 1; }; \
		echo "$(1): compiled in $$(( $$(date +%s) - start )) s"
	@$(GATE_LIMIT) vvp -n $(GATE_WORK)/$(1).vvp > $(GATE_WORK)/$(1).txt 2>&1; status=$$?; \
		grep '^gate-reset' $(GATE_WORK)/$(1).txt | sed 's/^gate-reset/$(1)/'; \
		if [ $$status -ne 0 ] || ! grep -q '^gate-reset: PASS' $(GATE_WORK)/$(1).txt; then \
			tail -5 $(GATE_WORK)/$(1).txt; echo "$(1): FAIL: $(2) netlist, log in $(GATE_WORK)/$(1).txt"; exit 1; fi
endef

gate-reset:
	$(call gate_need_netlist,gate-reset,fl_backend)
	$(call gate_reset_run,gate-reset,fl_backend,dv/gate/tb_gate_reset_backend.sv)

# The CSR unit alone: its own test and the reset from X on its netlist
gate-csr:
	$(call gate_need_netlist,gate-csr,fl_csr)
	@echo "gate-csr: building the CSR unit test on the fl_csr netlist"
	$(call verilate,gate_csr,tb_csr,rtl/fl_pkg.sv $(call gate_netlist,fl_csr) $(GATE_COMB_MODELS) \
		dv/gate/asap7_seq_models.v dv/unit/csr/tb_csr.sv,-Wno-SPECIFYIGN)
	@for seed in $(CSR_SEEDS); do \
		echo "gate-csr: seed $$seed"; \
		$(BUILD)/gate_csr/Vgate_csr $(SIM_RUN_FLAGS) +verilator+seed+$$seed || exit 1; \
	done
	@echo "gate-csr: PASS: the fl_csr netlist passes its unit test on $(words $(CSR_SEEDS)) seeds"

gate-reset-csr:
	$(call gate_need_netlist,gate-reset-csr,fl_csr)
	$(call gate_reset_run,gate-reset-csr,fl_csr,dv/gate/tb_gate_reset_csr.sv)
