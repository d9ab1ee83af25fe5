# Back end in the OpenROAD flow

# Pick the top, the whole back end unless a unit is named
FL_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))..)
FL_TOP ?= fl_backend

export PLATFORM = asap7
export DESIGN_NAME = $(FL_TOP)
export DESIGN_NICKNAME = $(FL_TOP)

# Read the shipped build, with the clock-gate wrapper replaced by the ASAP7 cell
FL_SOURCES := $(shell sed -e 's/\#.*//' $(FL_ROOT)/rtl/fl_backend.f)
export VERILOG_FILES = $(addprefix $(FL_ROOT)/,$(filter-out rtl/fl_clock_gate.sv,$(FL_SOURCES)))
export VERILOG_INCLUDE_DIRS = $(FL_ROOT)/rtl
export CLKGATE_MAP_FILE = $(FL_ROOT)/syn/clock_gate_asap7.v
export SDC_FILE = $(FL_ROOT)/syn/constraint.sdc

# Map each distinct module once, however many instances it has
export SYNTH_CANONICALIZE_TCL = $(FL_ROOT)/syn/canonicalize.tcl

# Synthesize with slang and keep every module for the area split
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE =
export ADDER_MAP_FILE =

# Time at the slow corner
export CORNER = WC
