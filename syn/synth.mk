# Synthesis runs with the OpenROAD flow

SYNTH_TOP ?= fl_backend
SYNTH_WORK = $(abspath $(BUILD))/synth
SYNTH_RESULTS = $(SYNTH_WORK)/orfs/results/asap7/$(SYNTH_TOP)/base
SYNTH_REPORTS = $(SYNTH_WORK)/orfs/reports/asap7/$(SYNTH_TOP)/base
SYNTH_TIMING = $(SYNTH_WORK)/$(SYNTH_TOP)-timing.txt
SYNTH_AREA = $(SYNTH_WORK)/$(SYNTH_TOP)-area.txt

# Cap the threads of each Yosys run
SYNTH_THREADS ?= 4

# RAM macros that fl_ram_1r1w can place, timed and counted from their Liberty files
SYNTH_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYNTH_MACRO_LIBS = $(foreach macro,$(SYNTH_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
SYNTH_AREA_ARGS = $(addprefix --macro-lib ,$(SYNTH_MACRO_LIBS))

.PHONY: synth synth-netlist synth-timing synth-area synth-unit synth-steer

# Report the area split and the timing even when one of them fails
synth: synth-netlist
	@status=0; \
		$(MAKE) --no-print-directory synth-area || status=1; \
		$(MAKE) --no-print-directory synth-timing || status=1; \
		if [ $$status -eq 0 ]; then echo "synth: PASS: area split and timing of $(SYNTH_TOP)"; \
		else echo "synth: FAIL: area split or timing of $(SYNTH_TOP), see above"; exit 1; fi

# Synthesize with the stock flow, hierarchy kept
synth-netlist:
	@test -n "$(FLOW_HOME)" || { echo "synth: FAIL: FLOW_HOME is not set"; exit 1; }
	@echo "synth: OpenROAD flow synthesis of $(SYNTH_TOP), log in $(SYNTH_WORK)/orfs/logs"
	@mkdir -p $(SYNTH_WORK)
	@TMPDIR=/tmp YOSYS_MAX_THREADS=$(SYNTH_THREADS) $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk FL_ROOT=$(CURDIR) \
		FL_TOP=$(SYNTH_TOP) WORK_HOME=$(SYNTH_WORK)/orfs synth > $(SYNTH_WORK)/$(SYNTH_TOP)-flow.txt 2>&1 \
		|| { tail -30 $(SYNTH_WORK)/$(SYNTH_TOP)-flow.txt; echo "synth: FAIL: flow synthesis of $(SYNTH_TOP)"; exit 1; }
	@echo "synth: netlist of $(SYNTH_TOP) written"

# Time the netlist at the slow corner
synth-timing: synth-netlist
	@echo "synth: OpenSTA of $(SYNTH_TOP) at the slow corner, report in $(SYNTH_TIMING)"
	@FL_TOP=$(SYNTH_TOP) FL_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" FL_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v FL_SDC=$(CURDIR)/syn/constraint.sdc \
		sta -no_splash -exit syn/timing.tcl > $(SYNTH_TIMING) 2>&1 \
		|| { tail -20 $(SYNTH_TIMING); echo "synth: FAIL: timing run of $(SYNTH_TOP)"; exit 1; }
	@sed -n "/timing: setup summary/,/timing: worst paths/p" $(SYNTH_TIMING) | grep -v "^timing: worst paths"
	@grep '^timing: \(PASS\|FAIL\)' $(SYNTH_TIMING) || { echo "synth: FAIL: no slack verdict in the timing report"; exit 1; }
	@grep -q '^timing: PASS' $(SYNTH_TIMING) || { echo "synth: FAIL: $(SYNTH_TOP) has negative setup slack"; exit 1; }
	@echo "synth: PASS: $(SYNTH_TOP) meets 384 MHz at the slow corner before placement"

# Split the cell area by module
synth-area: synth-netlist
	@python3 syn/area_split.py --top $(SYNTH_TOP) $(SYNTH_AREA_ARGS) --require fl_ram_1r1w \
		$(SYNTH_REPORTS)/synth_stat.txt > $(SYNTH_AREA); \
		status=$$?; cat $(SYNTH_AREA); exit $$status

# Synthesize and time one unit, for example make synth-unit UNIT=fl_sched
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: FAIL: name the unit, for example UNIT=fl_sched"; exit 1; }
	@$(MAKE) --no-print-directory synth-netlist SYNTH_TOP=$(UNIT)
	@python3 syn/area_split.py --top $(UNIT) --no-limit $(SYNTH_AREA_ARGS) $(SYNTH_WORK)/orfs/reports/asap7/$(UNIT)/base/synth_stat.txt \
		> $(SYNTH_WORK)/$(UNIT)-area.txt || { cat $(SYNTH_WORK)/$(UNIT)-area.txt; exit 1; }
	@cat $(SYNTH_WORK)/$(UNIT)-area.txt
	@$(MAKE) --no-print-directory synth-timing SYNTH_TOP=$(UNIT)

synth-steer:
	@$(MAKE) --no-print-directory synth-unit UNIT=fl_steer
include syn/pnr.mk
