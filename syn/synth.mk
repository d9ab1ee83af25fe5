# Synthesis runs with the OpenROAD flow

SYNTH_TOP ?= fl_backend
SYNTH_WORK = $(abspath $(BUILD))/synth
SYNTH_RESULTS = $(SYNTH_WORK)/orfs/results/asap7/$(SYNTH_TOP)/base
SYNTH_REPORTS = $(SYNTH_WORK)/orfs/reports/asap7/$(SYNTH_TOP)/base

.PHONY: synth synth-netlist synth-timing synth-area synth-steer
synth: synth-netlist synth-timing synth-area

# Synthesize with the stock flow, hierarchy kept
synth-netlist:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@echo "synth: OpenROAD flow synthesis of $(SYNTH_TOP) into $(SYNTH_WORK)/orfs"
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk FL_ROOT=$(CURDIR) \
		FL_TOP=$(SYNTH_TOP) WORK_HOME=$(SYNTH_WORK)/orfs synth

# Time the netlist at the slow corner
synth-timing: synth-netlist
	@echo "synth: OpenSTA at the slow corner, report in $(SYNTH_WORK)/timing.txt"
	FL_TOP=$(SYNTH_TOP) FL_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v FL_SDC=$(CURDIR)/syn/constraint.sdc \
		sta -no_splash -exit syn/timing.tcl > $(SYNTH_WORK)/timing.txt 2>&1 \
		|| { tail -20 $(SYNTH_WORK)/timing.txt; echo "synth: timing run failed"; exit 1; }
	@sed -n '/timing: setup summary/,/timing: worst paths/p' $(SYNTH_WORK)/timing.txt

# Split the cell area by module
synth-area: synth-netlist
	python3 syn/area_split.py --top $(SYNTH_TOP) $(SYNTH_REPORTS)/synth_stat.txt \
		> $(SYNTH_WORK)/area_split.txt; status=$$?; cat $(SYNTH_WORK)/area_split.txt; exit $$status

synth-steer:
	sh syn/steer/run.sh
