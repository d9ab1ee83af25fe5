# Layout runs with the OpenROAD flow

# Units laid out one per run, smallest first, each named as its module or as module-variant
PNR_UNITS ?= fl_rob_pointers fl_wakeup-small fl_lq_address-offset fl_decoder fl_muldiv_route fl_sq_retry fl_lq_side \
	fl_lq_resend fl_lsu_ring-store \
	fl_lsu_ring fl_lq_address-forward fl_lq_address-byte fl_lq_order_mark-load fl_lq_order_mark fl_lq_order_slice fl_sq_address-low fl_sq_address-page \
	fl_lq_pick fl_lsu_feed fl_lsu_atomic fl_lsu_result fl_lsu_pipe fl_lsu_lanes fl_lq_keys fl_lsu_complete fl_lq_arrival \
	fl_rob_exception fl_wakeup fl_sched_select fl_sched_payload_slice-bmask fl_freelist fl_sq_footprint fl_csr fl_sched_dispatch fl_sched_state \
	fl_div fl_mul fl_rob_commit \
	fl_rob_dispatch fl_sched_payload_slice fl_rename_group fl_lq_address fl_regfile_slice fl_pc_table fl_busy_table fl_sq_search fl_sq_control \
	fl_lq_status fl_rob_payload \
	fl_sq_address fl_lsu_tags fl_rob_status fl_sq_fields fl_map_table fl_cluster fl_lq_fields fl_decode_crack \
	fl_recover fl_steer fl_sq_data fl_sq_drain fl_decode_queue-last fl_decode_queue
PNR_MODULES = $(sort $(foreach unit,$(PNR_UNITS),$(call unit_module,$(unit))))
PNR_WORK = $(abspath $(BUILD))/pnr
PNR_CORES ?= 2

.PHONY: pnr pnr-unit pnr-report pnr-libs pnr-models pnr-timing

# Lay out every unit, then report them all even when one run fails
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FAIL: FLOW_HOME is not set"; exit 1; }
	@status=0; \
		for unit in $(PNR_UNITS); do \
			$(MAKE) --no-print-directory pnr-unit UNIT=$$unit PNR_REPORT=0 || status=1; \
		done; \
		python3 syn/pnr_report.py --work $(PNR_WORK) $(PNR_UNITS) || status=1; \
		$(MAKE) --no-print-directory pnr-timing || status=1; \
		if [ $$status -eq 0 ]; then echo "pnr: PASS: $(words $(PNR_UNITS)) units routed and timed at both corners, alone and joined"; \
		else echo "pnr: FAIL: see the runs above"; exit 1; fi

# Lay out one unit, for example make pnr-unit UNIT=fl_csr
PNR_REPORT ?= 1
pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: FAIL: name the unit, for example UNIT=fl_csr"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "pnr-unit: FAIL: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)/$(UNIT)
	@echo "pnr: layout of $(UNIT) started at $$(date -u +%H:%M:%S), log in $(PNR_WORK)/$(UNIT)/flow.txt"
	@start=$$(date +%s); \
		TMPDIR=/tmp YOSYS_MAX_THREADS=$(PNR_CORES) $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
			FL_ROOT=$(CURDIR) FL_TOP=$(call unit_module,$(UNIT)) FL_VARIANT=$(call unit_variant,$(UNIT)) FL_LAYOUT=1 \
			WORK_HOME=$(PNR_WORK)/$(UNIT) NUM_CORES=$(PNR_CORES) \
			> $(PNR_WORK)/$(UNIT)/flow.txt 2>&1; \
		status=$$?; \
		echo $$(( $$(date +%s) - start )) > $(PNR_WORK)/$(UNIT)/wall_seconds.txt; \
		if [ $$status -ne 0 ]; then tail -30 $(PNR_WORK)/$(UNIT)/flow.txt; echo "pnr: FAIL: flow run of $(UNIT)"; exit 1; fi
	@echo "pnr: layout of $(UNIT) finished in $$(cat $(PNR_WORK)/$(UNIT)/wall_seconds.txt) s"
	@if [ "$(PNR_REPORT)" = 1 ]; then python3 syn/pnr_report.py --work $(PNR_WORK) $(UNIT); fi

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
PNR_PARENTS_FILES = $(SYNTH_FLOW_FILES) syn/pnr.mk syn/pnr_parents.tcl syn/pnr_joined.py syn/yosys_netlist.py

# Assume one length for every net that reaches a unit, of the platform's average signal wire
PNR_WIRE_UM ?= 100
PNR_WIRE_RC = $(FLOW_HOME)/platforms/asap7/setRC.tcl

# Parameters that only number an instance, so its unit's model stands in for it
PNR_INDEX_PARAMS = CLUSTER_ID LANE1_NEIGHBOR LANE2_NEIGHBOR CLUSTER PAIR SUBSET_ID FIRST_FREE RESET_COUNT

# Ask the flow once for the cell libraries of each corner
pnr-libs:
	@test -n "$(FLOW_HOME)" || { echo "pnr-models: FAIL: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_LIBS)
	@for corner in WC BC; do \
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

# Join the back end with the units as black boxes and their instances pointed at the models
$(PNR_JOINED_WORK)/layout_params.v: syn/config.mk syn/pnr.mk syn/pnr_joined.py $(RTL_FILES)
	@mkdir -p $(PNR_JOINED_WORK)
	@python3 syn/pnr_joined.py --units "$(PNR_UNITS)" wrapper --config syn/config.mk --out $(PNR_JOINED_WORK)/layout_params.sv
	@yosys -q -l $(PNR_JOINED_WORK)/layout_params.txt -p "read_liberty -lib \
		$(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(SYNTH_MACRO_LIBS); \
		read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top fl_layout_params -Irtl \
		$(addprefix --blackboxed-module ,$(PNR_MODULES)) $(filter-out rtl/fl_clock_gate.sv $(MACRO_MODEL_FILES),$(RTL_FILES)) \
		syn/clock_gate_asap7.v $(PNR_JOINED_WORK)/layout_params.sv; write_verilog -noattr $@" > /dev/null 2>&1 \
		|| { tail -20 $(PNR_JOINED_WORK)/layout_params.txt; echo "pnr-timing: FAIL: elaboration of the layout parameters"; exit 1; }

# Synthesize the parents with a black box for each parameter set of a unit, made by syn/pnr_parents.tcl in
# the flow's canonicalize step. A change of the scripts sends the parents through the flow again, which the
# flow's time stamps would miss.
pnr-timing: pnr-models $(PNR_JOINED_WORK)/layout_params.v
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
