# Synthesis runs with the OpenROAD flow

comma := ,
SYNTH_TOP = fl_backend
SYNTH_WORK = $(abspath $(BUILD))/synth
SYNTH_UNIT_WORK = $(SYNTH_WORK)/units
SYNTH_NETLIST = $(SYNTH_WORK)/$(SYNTH_NAME).v
SYNTH_STAT = $(SYNTH_WORK)/$(SYNTH_NAME)-stat.txt
SYNTH_TIMING = $(SYNTH_WORK)/$(SYNTH_NAME)-timing.txt
SYNTH_AREA = $(SYNTH_WORK)/$(SYNTH_NAME)-area.txt

# Units left empty, for example SYNTH_EMPTY_UNITS=fl_lq-base, which times and counts the rest of
# the back end while a long unit is still in synthesis. The results then carry the name partial.
SYNTH_EMPTY_UNITS ?=
SYNTH_NAME = $(SYNTH_TOP)$(if $(SYNTH_EMPTY_UNITS),-partial)

# Cap the threads of each Yosys run
SYNTH_THREADS ?= 1

# RAM macros that fl_ram_1r1w can place, timed and counted from their Liberty files
SYNTH_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYNTH_MACRO_LIBS = $(foreach macro,$(SYNTH_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
SYNTH_AREA_ARGS = $(addprefix --macro-lib ,$(SYNTH_MACRO_LIBS))

# Units of the back end, each synthesized in its own run
SYNTH_UNIT_TABLE = syn/synth_units.txt
SYNTH_UNIT_ROWS := $(shell awk '!/^\#/ && NF == 5 {print $$1 "-" $$2 "|" $$3 "|" $$5}' $(SYNTH_UNIT_TABLE))
SYNTH_UNIT_IDS := $(foreach row,$(SYNTH_UNIT_ROWS),$(firstword $(subst |, ,$(row))))
SYNTH_UNIT_NETLISTS = $(foreach id,$(SYNTH_UNIT_IDS),$(SYNTH_UNIT_WORK)/$(id)$(if $(filter $(id),$(SYNTH_EMPTY_UNITS)),-empty).v)
unit_module = $(firstword $(subst -, ,$(1)))
unit_variant = $(word 2,$(subst -, ,$(1)))
unit_field = $(word $(2),$(subst |, ,$(filter $(1)|%,$(SYNTH_UNIT_ROWS))))
unit_params = $(subst $(comma), ,$(filter-out -,$(call unit_field,$(1),3)))
unit_blackboxes = $(sort $(foreach row,$(SYNTH_UNIT_ROWS),$(if $(filter $(call unit_module,$(1)),$(word 2,$(subst |, ,$(row)))),$(call unit_module,$(firstword $(subst |, ,$(row)))))))
unit_results = $(SYNTH_UNIT_WORK)/orfs/results/asap7/$(call unit_module,$(1))/$(2)

# Files that every unit's netlist depends on besides its own sources
SYNTH_FLOW_FILES = syn/config.mk syn/constraint.sdc syn/canonicalize.tcl syn/merge_modules.py syn/clock_gate_asap7.v

.PHONY: synth synth-netlist synth-timing synth-area synth-unit synth-unit-netlist synth-steer

# Report the area split and the timing even when one of them fails, side by side under make -j
synth: synth-netlist
	@status=0; \
		$(MAKE) --no-print-directory --output-sync=target -k synth-area synth-timing || status=1; \
		if [ $$status -eq 0 ]; then echo "synth: PASS: area split and timing of $(SYNTH_TOP)"; \
		else echo "synth: FAIL: area split or timing of $(SYNTH_TOP), see above"; exit 1; fi

# Synthesize every unit, then join their netlists
synth-netlist: $(SYNTH_NETLIST)
	@echo "synth: netlist of $(SYNTH_TOP) in $(SYNTH_NETLIST)"

$(SYNTH_NETLIST): $(SYNTH_UNIT_NETLISTS) syn/stitch_units.py syn/yosys_netlist.py
	@test -n "$(FLOW_HOME)" || { echo "synth: FAIL: FLOW_HOME is not set"; exit 1; }
	@python3 syn/stitch_units.py --table $(SYNTH_UNIT_TABLE) --work $(SYNTH_UNIT_WORK) $(addprefix --empty ,$(SYNTH_EMPTY_UNITS)) \
		--out $@.tmp --stat-out $(SYNTH_STAT)
	@mv $@.tmp $@

# List the sources of a unit, so that its netlist is made again only when they change. The
# list is made again with them too, in case the unit gained a module.
$(SYNTH_UNIT_WORK)/%.d: | $(SYNTH_UNIT_TABLE)
	@mkdir -p $(SYNTH_UNIT_WORK)
	@slang -q --ignore-unknown-modules --top $(call unit_module,$*) $(addprefix -G ,$(call unit_params,$*)) -Irtl \
		$(filter-out rtl/fl_clock_gate.sv $(MACRO_MODEL_FILES),$(RTL_FILES)) syn/clock_gate_asap7.v \
		--Mmodule $@ --depfile-target "$(SYNTH_UNIT_WORK)/$*.v $(SYNTH_UNIT_WORK)/$*-empty.v $@" --depfile-trim > /dev/null 2>&1 \
		|| { echo "synth: FAIL: slang cannot elaborate unit $*"; rm -f $@; exit 1; }

# Synthesize one unit with the units below it as black boxes: $(call synth_unit_run,ID,VARIANT,FLOW_ARGS)
# A change of the flow's own files sends the unit through the flow again, which the flow's time
# stamps would miss.
define synth_unit_run
	@test -n "$(FLOW_HOME)" || { echo "synth: FAIL: FLOW_HOME is not set"; exit 1; }
	@if [ -e $@ ] && [ -n "$(filter $(SYNTH_FLOW_FILES),$?)" ]; then \
		rm -f $(call unit_results,$(1),$(2))/1_1_yosys_canonicalize.rtlil; fi
	@mkdir -p $(SYNTH_UNIT_WORK)/logs
	@echo "synth: unit $(basename $(notdir $@)) started at $$(date -u +%H:%M:%S), log in $(SYNTH_UNIT_WORK)/logs/$(basename $(notdir $@)).txt"
	@start=$$(date +%s); \
		TMPDIR=/tmp YOSYS_MAX_THREADS=$(SYNTH_THREADS) $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
			FL_ROOT=$(CURDIR) FL_TOP=$(call unit_module,$(1)) FLOW_VARIANT=$(2) WORK_HOME=$(SYNTH_UNIT_WORK)/orfs \
			FL_SOURCE_FILES="$$(sed -e 's/^[^:]*://' $< | tr ' ' '\n' | sed -n 's|^rtl/|$(CURDIR)/rtl/|p' | tr '\n' ' ')" \
			FL_PARAMS="$(subst =, ,$(call unit_params,$(1)))" FL_BLACKBOXES="$(call unit_blackboxes,$(1))" $(3) \
			$(call unit_results,$(1),$(2))/1_2_yosys.v > $(SYNTH_UNIT_WORK)/logs/$(basename $(notdir $@)).txt 2>&1 \
		|| { tail -30 $(SYNTH_UNIT_WORK)/logs/$(basename $(notdir $@)).txt; echo "synth: FAIL: flow synthesis of unit $(basename $(notdir $@))"; exit 1; }; \
		cp $(call unit_results,$(1),$(2))/1_2_yosys.v $@; \
		echo "synth: unit $(basename $(notdir $@)) done in $$(( $$(date +%s) - start )) s"
endef

$(SYNTH_UNIT_WORK)/%.v: $(SYNTH_UNIT_WORK)/%.d $(SYNTH_FLOW_FILES)
	$(call synth_unit_run,$*,$(call unit_variant,$*))

# The same unit with its logic removed and its ports kept
$(SYNTH_UNIT_WORK)/%-empty.v: $(SYNTH_UNIT_WORK)/%.d $(SYNTH_FLOW_FILES)
	$(call synth_unit_run,$*,$(call unit_variant,$*)-empty,SYNTH_GUT=1)

ifneq ($(filter synth synth-netlist synth-area synth-timing gate gate-sim gate-reset $(SYNTH_WORK)/%,$(MAKECMDGOALS)),)
-include $(SYNTH_UNIT_IDS:%=$(SYNTH_UNIT_WORK)/%.d)
endif

# Time the joined netlist at the slow corner
synth-timing: $(SYNTH_NETLIST)
	@echo "synth: OpenSTA of $(SYNTH_TOP) at the slow corner, report in $(SYNTH_TIMING)"
	$(call synth_sta,$(SYNTH_TOP),$(SYNTH_NETLIST),$(SYNTH_TIMING))

# Time a netlist: $(call synth_sta,TOP,NETLIST,REPORT)
define synth_sta
	@FL_TOP=$(1) FL_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" FL_NETLIST=$(2) FL_SDC=$(CURDIR)/syn/constraint.sdc \
		sta -no_splash -exit syn/timing.tcl > $(3) 2>&1 \
		|| { tail -20 $(3); echo "synth: FAIL: timing run of $(1)"; exit 1; }
	@sed -n "/timing: setup summary/,/timing: worst paths/p" $(3) | grep -v "^timing: worst paths"
	@grep '^timing: \(PASS\|FAIL\)' $(3) || { echo "synth: FAIL: no slack verdict in the timing report"; exit 1; }
	@grep -q '^timing: PASS' $(3) || { echo "synth: FAIL: $(1) has negative setup slack"; exit 1; }
	@echo "synth: PASS: $(1) meets 384 MHz at the slow corner before placement"
endef

# Split the cell area by module
synth-area: $(SYNTH_NETLIST)
	@python3 syn/area_split.py --top $(SYNTH_TOP) $(SYNTH_AREA_ARGS) --require fl_ram_1r1w \
		$(SYNTH_STAT) > $(SYNTH_AREA); \
		status=$$?; cat $(SYNTH_AREA); exit $$status

# Synthesize one unit whole, with its own units inside it, for example make synth-unit UNIT=fl_sched
SYNTH_UNIT_RESULTS = $(SYNTH_WORK)/orfs/results/asap7/$(UNIT)/base
synth-unit-netlist:
	@test -n "$(UNIT)" || { echo "synth-unit: FAIL: name the unit, for example UNIT=fl_sched"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "synth-unit: FAIL: FLOW_HOME is not set"; exit 1; }
	@echo "synth-unit: OpenROAD flow synthesis of $(UNIT), log in $(SYNTH_WORK)/orfs/logs"
	@mkdir -p $(SYNTH_WORK)
	@TMPDIR=/tmp YOSYS_MAX_THREADS=$(SYNTH_THREADS) $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		FL_ROOT=$(CURDIR) FL_TOP=$(UNIT) WORK_HOME=$(SYNTH_WORK)/orfs synth > $(SYNTH_WORK)/$(UNIT)-flow.txt 2>&1 \
		|| { tail -30 $(SYNTH_WORK)/$(UNIT)-flow.txt; echo "synth-unit: FAIL: flow synthesis of $(UNIT)"; exit 1; }
	@echo "synth-unit: netlist of $(UNIT) written"

synth-unit: synth-unit-netlist
	@python3 syn/area_split.py --top $(UNIT) --no-limit $(SYNTH_AREA_ARGS) \
		$(SYNTH_WORK)/orfs/reports/asap7/$(UNIT)/base/synth_stat.txt \
		> $(SYNTH_WORK)/$(UNIT)-area.txt || { cat $(SYNTH_WORK)/$(UNIT)-area.txt; exit 1; }
	@cat $(SYNTH_WORK)/$(UNIT)-area.txt
	$(call synth_sta,$(UNIT),$(SYNTH_UNIT_RESULTS)/1_2_yosys.v,$(SYNTH_WORK)/$(UNIT)-timing.txt)

synth-steer:
	@$(MAKE) --no-print-directory synth-unit UNIT=fl_steer
include syn/pnr.mk
