# Layout runs with the OpenROAD flow

# Units laid out one per run, each named as its module or as module-variant
# The largest units come first, each followed by two smaller ones, so that the largest runs, which the memory
# budget lets few of at a time, start early and the smaller ones fill the other slots beside them.
PNR_UNITS ?= fl_steer fl_sq_fields fl_sq_search fl_decode_queue fl_regfile_slice fl_sched_payload_slice \
	fl_decode_queue-last fl_sq_address-low fl_rob_dispatch fl_mul fl_rob_commit fl_sched_state \
	fl_cluster fl_sched_dispatch fl_lq_arrival fl_recover fl_csr fl_lsu_complete \
	fl_lsu_tags fl_sq_footprint fl_lq_keys fl_decode_crack fl_freelist fl_lsu_lanes \
	fl_sq_address fl_lq_address-byte fl_sched_select fl_sq_drain fl_lq_address-forward fl_lsu_result \
	fl_map_table fl_lsu_atomic fl_wakeup fl_rob_status fl_rob_exception fl_lsu_pipe \
	fl_rob_payload fl_lsu_feed fl_div fl_sq_address-page fl_lq_pick fl_lq_order_slice \
	fl_rename_group fl_lq_order_mark fl_lq_address-offset fl_sq_data fl_muldiv_route fl_lsu_ring \
	fl_lq_status fl_sq_retry fl_lsu_ring-store fl_busy_table fl_decoder fl_lq_resend \
	fl_sq_control fl_wakeup-small fl_lq_order_mark-load fl_lq_fields fl_lq_side fl_rob_pointers \
	fl_pc_table fl_lq_address fl_sched_payload_slice-bmask
PNR_MODULES = $(sort $(foreach unit,$(PNR_UNITS),$(call unit_module,$(unit))))
PNR_WORK = $(abspath $(BUILD))/pnr
pnr_results = $(PNR_WORK)/$(1)/results/asap7/$(1)/base

# Run several layouts at once, each with its share of the cores
PNR_JOBS ?= $(shell cores=$$(nproc); echo $$(( cores > 3 ? cores / 2 : 1 )))
PNR_CORES ?= $(shell cores=$$(nproc); echo $$(( cores > $(PNR_JOBS) ? cores / $(PNR_JOBS) : 1 )))

# Start a run only when its memory fits beside the others
# A run holds the peak of its detailed routing from its start, because the peak comes late. The tiers follow
# the peaks of steering (12 GB), the map table (8 GB) and a register-file slice (6 GB), by cell count, and a unit
# under 10,000 cells takes 3 GB. PNR_MEMORY_GB_unit sets a unit's share by hand.
PNR_MEMORY_GB ?= $(shell awk '/^MemTotal:/ {print int($$2 / 1048576) - 2}' /proc/meminfo)
PNR_MEMORY_DIR = $(PNR_WORK)/memory
PNR_MEMORY_10 = fl_decode_queue fl_decode_queue-last fl_mul fl_cluster fl_recover fl_lsu_tags fl_decode_crack fl_sq_address
PNR_MEMORY_8 = fl_map_table fl_sq_drain fl_rob_status fl_rob_payload fl_sq_address-page fl_rename_group fl_sq_data \
	fl_lq_status fl_busy_table fl_sq_control fl_lq_fields fl_pc_table
PNR_MEMORY_6 = fl_regfile_slice fl_sched_payload_slice fl_sq_fields fl_sq_search fl_lq_address fl_sq_address-low fl_rob_dispatch fl_rob_commit
PNR_MEMORY_GB_fl_steer ?= 12
pnr_memory = $(or $(PNR_MEMORY_GB_$(1)),$(firstword $(foreach size,10 8 6,$(if $(filter $(1),$(PNR_MEMORY_$(size))),$(size)))),3)

# Files of the flow besides a unit's sources
PNR_FLOW_FILES = $(SYNTH_FLOW_FILES) syn/clock_pin.tcl syn/reset_untimed.tcl syn/reset_timed.tcl syn/cts_repair.tcl \
	syn/pnr_figures.tcl
PNR_FLOW = $(MAKE) -C $(FLOW_HOME) $(PNR_FLOW_ARGS)
PNR_STAMPS = $(PNR_UNITS:%=$(PNR_WORK)/%/passed)

.PHONY: pnr pnr-unit pnr-gate pnr-report pnr-libs pnr-models pnr-timing

# Lay out every unit and run the gate-level checks side by side, then report them all even when one fails
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FAIL: FLOW_HOME is not set"; exit 1; }
	@echo "pnr: $(words $(PNR_UNITS)) units, $(PNR_JOBS) at once with $(PNR_CORES) threads each and $(PNR_MEMORY_GB) GB among them"
	@status=0; \
		$(MAKE) --no-print-directory -k -j $(PNR_JOBS) PNR_JOBS=$(PNR_JOBS) PNR_CORES=$(PNR_CORES) \
			PNR_MEMORY_GB=$(PNR_MEMORY_GB) pnr-gate $(PNR_STAMPS) || status=1; \
		python3 syn/pnr_report.py --work $(PNR_WORK) $(PNR_UNITS) || status=1; \
		$(MAKE) --no-print-directory pnr-timing || status=1; \
		if [ $$status -eq 0 ]; then echo "pnr: PASS: $(words $(PNR_UNITS)) units routed and timed at both corners, alone and joined, and the netlist passed its gate-level checks"; \
		else echo "pnr: FAIL: see the runs above"; exit 1; fi

# Lay out one unit, for example make pnr-unit UNIT=fl_csr
pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: FAIL: name the unit, for example UNIT=fl_csr"; exit 1; }
	@$(MAKE) --no-print-directory $(PNR_WORK)/$(UNIT)/passed

# Lay out a unit unless its run passed on the current sources, config and SDC
# The stamps hold a digest of the unit's sources, the flow's files in syn/ and the config without the lines of
# other units, so that a setting of one unit sends only that unit through the flow again. The flow goes on from its
# last finished step but cannot see a change of these inputs, so a run that began on other inputs is cleared first.
# The flow's make is named through PNR_FLOW, so that make -n lists the run instead of starting it.
pnr_digest = { cat $$(cat $(@D)/sources.txt) $(filter-out syn/config.mk,$(PNR_FLOW_FILES)); \
	grep -Ev '^[A-Z_]+_fl_[a-z0-9_]+(-[a-z0-9]+)?[[:space:]]*[?:]?=' syn/config.mk; \
	grep -E '^[A-Z_]+_($(call unit_module,$*)|$*)[[:space:]]*[?:]?=' syn/config.mk; } | sha1sum | cut -d ' ' -f 1
$(PNR_WORK)/%/passed: $(RTL_FILES) $(PNR_FLOW_FILES)
	@test -n "$(FLOW_HOME)" || { echo "pnr: FAIL: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(@D)
	@params="$$(sed -n 's/^FL_PARAMS_$*[[:space:]]*=//p' syn/config.mk)"; \
		test -z "$(call unit_variant,$*)" || test -n "$$params" || { echo "pnr: FAIL: no FL_PARAMS_$* in syn/config.mk"; exit 1; }; \
		slang -q --ignore-unknown-modules --top $(call unit_module,$*) $$(echo $$params | xargs -r -n 2 printf -- '-G %s=%s ') \
			-Irtl $(filter-out rtl/fl_clock_gate.sv $(MACRO_MODEL_FILES),$(RTL_FILES)) syn/clock_gate_asap7.v \
			--Mmodule $(@D)/sources.txt --depfile-trim > /dev/null 2>&1 \
		|| { echo "pnr: FAIL: slang cannot elaborate unit $*"; exit 1; }
	@digest="$$($(pnr_digest))"; \
		if [ "$$(cat $@ 2> /dev/null)" = "$$digest" ]; then \
			touch $@; echo "pnr: $* passed before on its current sources, config and SDC"; exit 0; fi; \
		rm -f $@; \
		if [ "$$(cat $(@D)/started 2> /dev/null)" = "$$digest" ]; then echo "pnr: $* resumes its run in $(@D)"; \
		else \
			rm -rf $(addprefix $(@D)/,results logs reports objects flow.txt wall_seconds.txt); \
			echo "$$digest" > $(@D)/started; \
		fi; \
		need=$(call pnr_memory,$*); \
		sh syn/pnr_memory.sh $(PNR_MEMORY_DIR) $* $$need $(PNR_MEMORY_GB) $$$$ || exit 1; \
		echo "pnr: layout of $* started at $$(date -u +%H:%M:%S) with $(PNR_CORES) threads and $$need GB, log in $(@D)/flow.txt"; \
		start=$$(date +%s); \
		MAKEFLAGS= TMPDIR=/tmp YOSYS_MAX_THREADS=$(PNR_CORES) $(PNR_FLOW) FL_TOP=$(call unit_module,$*) \
			FL_VARIANT=$(call unit_variant,$*) FL_LAYOUT=1 WORK_HOME=$(@D) NUM_CORES=$(PNR_CORES) \
			FL_SOURCE_FILES="$$(sed -n 's|^rtl/|$(CURDIR)/rtl/|p' $(@D)/sources.txt | tr '\n' ' ')" \
			>> $(@D)/flow.txt 2>&1; \
		status=$$?; \
		rm -f $(PNR_MEMORY_DIR)/$*.gb; \
		echo $$(( $$(cat $(@D)/wall_seconds.txt 2> /dev/null || echo 0) + $$(date +%s) - start )) > $(@D)/wall_seconds.txt; \
		if [ $$status -ne 0 ]; then tail -30 $(@D)/flow.txt | sed 's/^/$*: /'; echo "pnr: FAIL: flow run of $*"; exit 1; fi; \
		echo "pnr: layout of $* finished after $$(cat $(@D)/wall_seconds.txt) s of flow time"; \
		python3 syn/pnr_report.py --work $(PNR_WORK) $* || exit 1; \
		echo "$$digest" > $@

# Run the gate-level checks on the netlist of make synth, one step at a time, in the memory of one simulator
PNR_GATE_LOG = $(PNR_WORK)/gate.txt
pnr-gate:
	@test -s $(SYNTH_NETLIST) || { echo "pnr: FAIL: no netlist in $(SYNTH_NETLIST) for the gate-level checks, run make synth first"; exit 1; }
	@sh syn/pnr_memory.sh $(PNR_MEMORY_DIR) gate $(GATE_MEMORY_GB) $(PNR_MEMORY_GB) $$PPID
	@echo "pnr: gate-level checks of $(SYNTH_NETLIST) started at $$(date -u +%H:%M:%S), log in $(PNR_GATE_LOG)"
	@mkdir -p $(PNR_WORK); \
		$(MAKE) --no-print-directory -j 1 gate JOBS=2 > $(PNR_GATE_LOG) 2>&1; status=$$?; \
		rm -f $(PNR_MEMORY_DIR)/gate.gb; \
		grep '^gate[a-z-]*: \(PASS\|FAIL\)' $(PNR_GATE_LOG); \
		if [ $$status -ne 0 ]; then tail -20 $(PNR_GATE_LOG); echo "pnr: FAIL: gate-level checks, log in $(PNR_GATE_LOG)"; exit 1; fi

# Report the finished runs again
pnr-report:
	@python3 syn/pnr_report.py --work $(PNR_WORK) $(PNR_UNITS)

# Joined timing of the laid-out units
PNR_JOINED_WORK = $(abspath $(BUILD))/pnr-joined
PNR_MODELS = $(PNR_JOINED_WORK)/models
PNR_JOINED_RESULTS = $(PNR_JOINED_WORK)/orfs/results/asap7/fl_backend/base
PNR_JOINED_REPORT = $(PNR_JOINED_WORK)/timing.txt
PNR_FLOW_ARGS = DESIGN_CONFIG=$(CURDIR)/syn/config.mk FL_ROOT=$(CURDIR)
PNR_LIBS = $(PNR_JOINED_WORK)/libs
pnr_flow_libs = $$(cat $(PNR_LIBS)/$(1).txt)
PNR_UNITS_FILE = $(PNR_JOINED_WORK)/units.txt
PNR_PARENTS_FILES = $(SYNTH_FLOW_FILES) syn/pnr.mk syn/pnr_parents.tcl syn/pnr_joined.py syn/yosys_netlist.py $(PNR_UNITS_FILE)

# Assume one length for every net that reaches a unit, of the platform's average signal wire
PNR_WIRE_UM ?= 100
PNR_WIRE_RC = $(FLOW_HOME)/platforms/asap7/setRC.tcl

# Parameters that only number an instance, so its unit's model stands in for it
PNR_INDEX_PARAMS = CLUSTER_ID LANE1_NEIGHBOR LANE2_NEIGHBOR CLUSTER PAIR SUBSET_ID FIRST_FREE RESET_COUNT

# Ask the flow once for the cell libraries of each corner
pnr-libs:
	@test -n "$(FLOW_HOME)" || { echo "pnr-models: FAIL: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_LIBS); \
		for corner in WC BC; do \
			$(MAKE) -s --no-print-directory -C $(FLOW_HOME) $(PNR_FLOW_ARGS) print-$${corner}_LIB_FILES \
				| sed 's/^[A-Z_]*: //' > $(PNR_LIBS)/$$corner.txt || exit 1; \
			test -s $(PNR_LIBS)/$$corner.txt || { echo "pnr-models: FAIL: no $$corner cell libraries from the flow"; exit 1; }; \
		done

# Write a model of each finished unit at both corners, its cell named as the unit with __ for -
pnr-models: pnr-libs
	@mkdir -p $(PNR_MODELS)
	@wc_libs="$(call pnr_flow_libs,WC)"; bc_libs="$(call pnr_flow_libs,BC)"; count=0; \
		for unit in $(PNR_UNITS); do \
			module=$${unit%%-*}; \
			run=$(PNR_WORK)/$$unit/results/asap7/$$unit/base; \
			test -f $$run/6_final.spef || continue; \
			count=$$((count + 1)); \
			test $(PNR_MODELS)/$${unit}_BC_shortest.lib -nt $$run/6_final.spef && continue; \
			mkdir -p $(PNR_MODELS)/$$unit; \
			for corner in WC BC; do \
				FL_UNIT=$$module FL_RUN=$$run FL_MODEL_DIR=$(PNR_MODELS)/$$unit FL_CORNER=$$corner FL_LIBS_WC="$$wc_libs" \
					FL_LIBS_BC="$$bc_libs" sta -no_splash -exit syn/pnr_model.tcl > $(PNR_MODELS)/$$unit/$$corner.log 2>&1 \
					|| { tail -20 $(PNR_MODELS)/$$unit/$$corner.log; echo "pnr-models: FAIL: $$corner model of $$unit"; exit 1; }; \
				python3 syn/pnr_joined.py --units $$unit models --model $(PNR_MODELS)/$$unit/$${module}_$$corner.lib \
					--shortest $(PNR_MODELS)/$$unit/$${module}_$${corner}_shortest.txt --out $(PNR_MODELS)/$${unit}_$$corner.lib \
					--out-shortest $(PNR_MODELS)/$${unit}_$${corner}_shortest.lib || exit 1; \
			done; \
			echo "pnr-models: $$unit written"; \
		done; \
		echo "pnr-models: $$count of $(words $(PNR_UNITS)) units have a finished layout in $(PNR_WORK)"

# Read the design with every layout unit as a black box: $(call pnr_read_boxed,TOP,EXTRA_FILES)
pnr_read_boxed = read_liberty -lib $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYNTH_MACRO_LIBS); read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $(1) -Irtl \
	$(addprefix --blackboxed-module ,$(PNR_MODULES)) $(filter-out rtl/fl_clock_gate.sv $(MACRO_MODEL_FILES),$(RTL_FILES)) \
	syn/clock_gate_asap7.v $(2)

# Keep the unit list in a file that changes with it, so that the parents and their parameters follow a new list
.PHONY: pnr-units-list
$(PNR_UNITS_FILE): pnr-units-list
	@mkdir -p $(@D)
	@echo "$(PNR_UNITS)" | cmp -s - $@ || echo "$(PNR_UNITS)" > $@

# Join the back end with the units as black boxes and their instances pointed at the models
$(PNR_JOINED_WORK)/layout_params.v: syn/config.mk syn/pnr.mk syn/pnr_joined.py $(RTL_FILES) $(PNR_UNITS_FILE)
	@mkdir -p $(PNR_JOINED_WORK)
	@python3 syn/pnr_joined.py --units "$(PNR_UNITS)" wrapper --config syn/config.mk --out $(PNR_JOINED_WORK)/layout_params.sv
	@yosys -q -l $(PNR_JOINED_WORK)/layout_params.txt -p "$(call pnr_read_boxed,fl_layout_params,$(PNR_JOINED_WORK)/layout_params.sv); \
		write_verilog -noattr $@" > /dev/null 2>&1 \
		|| { tail -20 $(PNR_JOINED_WORK)/layout_params.txt; echo "pnr-timing: FAIL: elaboration of the layout parameters"; exit 1; }

# Check that every module outside the units holds connections only, because no layout run places its cells, then
# synthesize the parents with a black box for each parameter set of a unit, made by syn/pnr_parents.tcl in the
# flow's canonicalize step, and check their netlist again. The RTL check comes first because it is quick,
# where a shorter PNR_UNITS would leave most of the design to the parents' synthesis. A change of the scripts or of
# the unit list sends the parents through the flow again, which the flow's time stamps would miss.
pnr-timing: pnr-models $(PNR_JOINED_WORK)/layout_params.v
	@echo "pnr-timing: elaboration of the parents, log in $(PNR_JOINED_WORK)/parents_rtl.txt"
	@yosys -q -l $(PNR_JOINED_WORK)/parents_rtl.txt -p "$(call pnr_read_boxed,$(SYNTH_TOP)); hierarchy -top $(SYNTH_TOP); \
		proc; opt -purge; write_verilog -noattr -noexpr $(PNR_JOINED_WORK)/parents_rtl.v" > /dev/null 2>&1 \
		|| { tail -20 $(PNR_JOINED_WORK)/parents_rtl.txt; echo "pnr-timing: FAIL: elaboration of the parents"; exit 1; }
	@python3 syn/pnr_joined.py --units "$(PNR_UNITS)" own-cells --netlist $(PNR_JOINED_WORK)/parents_rtl.v --stage RTL
	@echo "pnr-timing: synthesis of the parents' own logic, log in $(PNR_JOINED_WORK)/synth.txt"
	@checkpoint=$(PNR_JOINED_RESULTS)/1_1_yosys_canonicalize.rtlil; \
		for file in $(PNR_PARENTS_FILES); do test $$file -nt $$checkpoint && rm -f $$checkpoint; done; \
		YOSYS_MAX_THREADS=1 $(MAKE) -C $(FLOW_HOME) $(PNR_FLOW_ARGS) FL_TOP=fl_backend FL_BLACKBOXES="$(PNR_MODULES)" \
			SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/pnr_parents.tcl WORK_HOME=$(PNR_JOINED_WORK)/orfs \
			$(PNR_JOINED_RESULTS)/1_2_yosys.v > $(PNR_JOINED_WORK)/synth.txt 2>&1 \
		|| { tail -20 $(PNR_JOINED_WORK)/synth.txt; echo "pnr-timing: FAIL: synthesis of the parents"; exit 1; }
	@log=$(PNR_JOINED_WORK)/orfs/logs/asap7/fl_backend/base/1_1_yosys_canonicalize.log; \
		grep -q '^pnr-parents: [0-9]* black boxes' $$log \
		|| { echo "pnr-timing: FAIL: the parents were not read with a black box for each parameter set"; exit 1; }; \
		resized=$$(sed -n '/^pnr-parents: [0-9]* black boxes/,$$p' $$log | grep -c 'Resizing cell port'); \
		test $$resized -eq 0 || { echo "pnr-timing: FAIL: $$resized unit connections resized in the parents"; exit 1; }
	@python3 syn/pnr_joined.py --units "$(PNR_UNITS)" own-cells --netlist $(PNR_JOINED_RESULTS)/1_2_yosys.v --stage "synthesized netlist"
	@python3 syn/pnr_joined.py --units "$(PNR_UNITS)" netlist --netlist $(PNR_JOINED_RESULTS)/1_2_yosys.v \
		--reference $(PNR_JOINED_WORK)/layout_params.v --models $(PNR_MODELS) --index-params "$(PNR_INDEX_PARAMS)" \
		--out $(PNR_JOINED_WORK)/fl_backend.v --list $(PNR_JOINED_WORK)/instances.txt
	@echo "pnr-timing: OpenSTA of the joined back end at WC and BC, report in $(PNR_JOINED_REPORT)"
	@rc="$$(sed -n 's/^set_wire_rc -signal -resistance \([^ ]*\) -capacitance \([^ ]*\)$$/\1 \2/p' $(PNR_WIRE_RC))"; \
		test -n "$$rc" || { echo "pnr-timing: FAIL: no signal wire RC in $(PNR_WIRE_RC)"; exit 1; }; \
		FL_LIBS_WC="$(call pnr_flow_libs,WC)" FL_LIBS_BC="$(call pnr_flow_libs,BC)" FL_MODEL_DIR=$(PNR_MODELS) \
		FL_UNITS="$(sort $(PNR_UNITS) $(PNR_MODULES))" FL_NETLIST=$(PNR_JOINED_WORK)/fl_backend.v \
		FL_SDC=$(CURDIR)/syn/constraint.sdc FL_LAYOUT=1 \
		FL_WIRE_UM=$(PNR_WIRE_UM) FL_WIRE_RES_PER_UM=$${rc% *} FL_WIRE_CAP_PER_UM=$${rc#* } FL_PATH_COUNT=20000 \
		sta -no_splash -exit syn/pnr_timing.tcl > $(PNR_JOINED_REPORT) 2>&1 \
		|| { tail -20 $(PNR_JOINED_REPORT); echo "pnr-timing: FAIL: timing run of the joined back end"; exit 1; }
	@grep '^joined: \(wire\|[a-z]* [A-Z]* worst\|no model\)' $(PNR_JOINED_REPORT) || true
	@grep -q '^joined: \(PASS\|FAIL\)' $(PNR_JOINED_REPORT) || { echo "pnr-timing: FAIL: no verdict in the timing report"; exit 1; }
	@grep '^joined: \(PASS\|FAIL\)' $(PNR_JOINED_REPORT) | sed 's/^joined/pnr-timing/'
	@grep -q '^joined: PASS' $(PNR_JOINED_REPORT)
