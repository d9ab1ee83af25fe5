# Back end in the OpenROAD flow

# Pick the top, the whole back end unless a unit is named
FL_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))..)
FL_TOP ?= fl_backend

export PLATFORM = asap7

# Name a run of other parameters after its module and variant, for example fl_lq_address-byte
FL_VARIANT ?=
FL_RUN_NAME = $(FL_TOP)$(if $(FL_VARIANT),-$(FL_VARIANT))
export DESIGN_NAME = $(FL_TOP)
export DESIGN_NICKNAME = $(FL_RUN_NAME)

# Size the slices that their parents instantiate at other than the default parameters
# The plain run of a module takes its largest slice and each variant one other parameter set. The LQ's
# ring, with 64 entries, is the plain ring. A unit run of make synth passes its own FL_PARAMS.
FL_PARAMS_fl_decode_queue = DATA_W 83
FL_PARAMS_fl_decode_queue-last = DATA_W 81
FL_PARAMS_fl_sq_address = WIDTH 44 READS 2
FL_PARAMS_fl_sq_address-page = WIDTH 44 READS 1
FL_PARAMS_fl_sq_address-low = WIDTH 20 READS 2 SHARED_W 12
FL_PARAMS_fl_sq_data = WIDTH 32
FL_PARAMS_fl_lq_address = WIDTH 21 READS 2
FL_PARAMS_fl_lq_address-byte = WIDTH 8 READS 2
FL_PARAMS_fl_lq_address-forward = WIDTH 8 READS 1
FL_PARAMS_fl_lq_address-offset = WIDTH 3 READS 1
FL_PARAMS_fl_lsu_ring = DEPTH 64
FL_PARAMS_fl_lsu_ring-store = DEPTH 48
FL_PARAMS_fl_wakeup-small = ENTRIES 4 OWN_SETS 2
FL_PARAMS_fl_lq_order_mark-load = UPDATES 0
FL_PARAMS_fl_sched_payload_slice-bmask = WIDTH 16 CLEAR 1
FL_PARAMS ?= $(FL_PARAMS_$(FL_RUN_NAME))

# Read the shipped build, or the sources of one unit, with the clock-gate wrapper replaced by
# the ASAP7 cell
FL_SOURCES := $(shell sed -e 's/\#.*//' $(FL_ROOT)/rtl/fl_backend.f)
FL_SOURCE_FILES ?= $(addprefix $(FL_ROOT)/,$(filter-out rtl/fl_clock_gate.sv,$(FL_SOURCES)))
export VERILOG_FILES = $(FL_SOURCE_FILES)
export VERILOG_INCLUDE_DIRS = $(FL_ROOT)/rtl
export CLKGATE_MAP_FILE = $(FL_ROOT)/syn/clock_gate_asap7.v
export SDC_FILE = $(FL_ROOT)/syn/constraint.sdc

# Set the parameters of one unit instance, and leave the units inside it as black boxes
export VERILOG_TOP_PARAMS = $(FL_PARAMS)
export SYNTH_BLACKBOXES = $(FL_BLACKBOXES)

# Map each distinct module once, however many instances it has
export SYNTH_CANONICALIZE_TCL = $(FL_ROOT)/syn/canonicalize.tcl

# Synthesize with slang and keep every module for the area split
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE =
export ADDER_MAP_FILE =

# RAM macros behind fl_ram_1r1w, taken from the platform as blackboxes
FL_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(FL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Time at the slow corner, and at both corners after placement
# The macro libraries have one corner only, so each corner reads the same macro timing.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the core and spread the cells
# A unit with more pins than the edge of a 35% core holds one track apart gets a larger core, with the
# edge about a fifth longer than its pins need. The LQ's order-check keys have 16,564 pins around 6,190 cells,
# so their pins also go on M6 and M7, because on M4 and M5 alone the core would be nearly 250 um on a side.
# Rename's group control and steering get room for the hold buffers of their input-fed registers, which left
# global routing of the group control too congested at 35%. The cluster's global routing overflowed by 3 of
# its 866,939 track resources at 35%.
FL_UTILIZATION_fl_lq_keys = 2.5
FL_UTILIZATION_fl_lsu_feed = 6
FL_UTILIZATION_fl_sched_dispatch = 10
FL_UTILIZATION_fl_sched_state = 10
FL_UTILIZATION_fl_sq_footprint = 12
FL_UTILIZATION_fl_sq_control = 19
FL_UTILIZATION_fl_rob_dispatch = 22
FL_UTILIZATION_fl_sq_search = 26
FL_UTILIZATION_fl_decode_crack = 27
FL_UTILIZATION_fl_lsu_lanes = 28
FL_UTILIZATION_fl_cluster = 30
FL_UTILIZATION_fl_rename_group = 25
FL_UTILIZATION_fl_steer = 25
export CORE_UTILIZATION = $(or $(FL_UTILIZATION_$(FL_TOP)),35)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Ease pin access and detailed routing
# One free site on each side of every cell leaves the router room to reach the M1 pins, and
# global routing keeps half of each layer's tracks in reserve instead of the platform's quarter.
# Steering keeps 23%, because at half its global routing in a 25% core still overflowed beside the pins
# of one edge, and 23% is the reserve at which the router found that this congestion would clear.
FL_ROUTING_LAYER_ADJUSTMENT_fl_steer = 0.23
# The register-file slice keeps 44%. At half, the global routing of the whole copy, which has the same density,
# overflowed after timing repair, and 44% is the reserve at which the router found that it would clear.
FL_ROUTING_LAYER_ADJUSTMENT_fl_regfile_slice = 0.44
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
export FASTROUTE_TCL =
export ROUTING_LAYER_ADJUSTMENT = $(or $(FL_ROUTING_LAYER_ADJUSTMENT_$(FL_TOP)),0.5)

# Place the pins one track apart, and the clock pin two free tracks from any other
# The memory pipe has 2,345 pins, more than the edge of its core holds at the default spacing of two tracks.
# The clock wire at a pin with neighbours one track away broke the M5 spacing to both of them in rename's
# group control, so before global placement the clock pin alone moves to the nearest track of the die edge
# that has no other pin within two tracks.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
FL_PIN_LAYERS_H_fl_lq_keys = M4 M6
FL_PIN_LAYERS_V_fl_lq_keys = M5 M7
export IO_PLACER_H = $(or $(FL_PIN_LAYERS_H_$(FL_TOP)),M4)
export IO_PLACER_V = $(or $(FL_PIN_LAYERS_V_$(FL_TOP)),M5)
export PRE_GLOBAL_PLACE_TCL = $(FL_ROOT)/syn/clock_pin.tcl

# Repair every violating endpoint with a margin
# The register-file slice's row latches are open while their write data settle, so their D pins borrow
# time and report a slack of exactly zero, which a margin would count as a violation that no repair removes.
export TNS_END_PERCENT = 100
FL_SETUP_SLACK_MARGIN_fl_regfile_slice = 0
export SETUP_SLACK_MARGIN = $(or $(FL_SETUP_SLACK_MARGIN_$(FL_TOP)),20)
export HOLD_SLACK_MARGIN = 20

# Leave the reset untimed until the tree is built
# The reset reaches every register on one net that placement buffers, so its paths are
# false until clock tree synthesis and timed from there on.
export PRE_FLOORPLAN_TCL = $(FL_ROOT)/syn/reset_untimed.tcl
export PRE_CTS_TCL = $(FL_ROOT)/syn/reset_timed.tcl

# Allow more hold buffers where many registers are fed straight from the inputs
# Rename's group control and steering register over 2,000 bits of their micro-ops from their inputs, and the
# hold repair of those bits after clock tree synthesis needs more buffers than the flow's cap of 20% of the
# instances. Such a unit skips the flow's repair there and repairs in the hook with its own cap.
FL_HOLD_BUFFER_PERCENT_fl_rename_group = 50
FL_HOLD_BUFFER_PERCENT_fl_steer = 50
ifneq ($(FL_HOLD_BUFFER_PERCENT_$(FL_TOP)),)
export FL_HOLD_BUFFER_PERCENT = $(FL_HOLD_BUFFER_PERCENT_$(FL_TOP))
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(FL_ROOT)/syn/cts_repair.tcl
endif

# Write the figures of each corner after the final report
export POST_FINAL_REPORT_TCL = $(FL_ROOT)/syn/pnr_figures.tcl
