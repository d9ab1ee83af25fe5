# Fleecy-OoO build and test

BUILD ?= build
VERILATOR ?= verilator
JOBS ?= 4

# The shipped build and the simulation models of its RAM macros. Synthesis reads the
# macros from their Liberty files instead, so the models stay out of rtl/fl_backend.f.
RTL_FILES := $(shell sed -e 's/\#.*//' rtl/fl_backend.f)
MACRO_MODEL_FILES := $(shell sed -e 's/\#.*//' rtl/macro/fl_macro_models.f)
RTL_FILES += $(MACRO_MODEL_FILES)

# Compiler cache in the build folder, so that a run needs no HOME. Precompiled
# headers are cached only when their defines and time stamps are not hashed.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# Simulation flags shared by every testbench
SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -j $(JOBS) -Irtl
SIM_RUN_FLAGS := +verilator+rand+reset+2

# Unit testbenches run short programs, so their C++ is lightly optimized and
# loops of more than four passes stay loops, which builds them in half the time.
# One object per C++ file lets the compiler cache skip every file that a small
# RTL change leaves alone. A build's own flags come later and override these.
UNIT_BUILD_FLAGS := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --unroll-count 4 --output-groups 0

# Build a Verilator testbench: $(call verilate,NAME,TOP,SOURCES,EXTRA_FLAGS)
define verilate
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(SIM_FLAGS) $(UNIT_BUILD_FLAGS) $(4) --top-module $(2) --Mdir $(BUILD)/$(1) -o V$(1) $(3) > $(BUILD)/$(1)/build.log 2>&1 \
		|| (tail -40 $(BUILD)/$(1)/build.log; echo "verilate: build failed"; exit 1)
endef

UNIT_TESTS :=
TOP_TESTS :=
FORMAL_TESTS :=

.PHONY: all lint test elab synth pnr model formal mutants clean
all: lint test elab

include $(wildcard dv/unit/*/*.mk)
include $(wildcard dv/tests/*.mk)
include $(wildcard dv/tb/*.mk)
include $(wildcard dv/murphi/*.mk)
include $(wildcard dv/formal/*.mk)
include syn/synth.mk
include $(wildcard dv/gate/*.mk)

# Start the longest builds first, so that a parallel run does not end waiting for them
TEST_FIRST := $(if $(TB_FULL_RUN),tb-build) $(filter test-lsu test-rename,$(UNIT_TESTS))
test: $(TEST_FIRST) $(UNIT_TESTS) $(TOP_TESTS)
	@echo "test: all $(words $(UNIT_TESTS) $(TOP_TESTS)) test targets passed"

formal: $(FORMAL_TESTS)
	@test -n "$(FORMAL_TESTS)" || { echo "formal: no proof is defined yet"; exit 1; }
	@echo "formal: all $(words $(FORMAL_TESTS)) proofs passed"

# Planted faults, each applied to a copy of the tree and run against its test. MUTANT_ROWS
# picks some rows of the table by id.
MUTANT_JOBS ?= 4
mutants:
	python3 dv/scripts/mutants.py run --build $(BUILD) --jobs $(MUTANT_JOBS) $(if $(MUTANT_ROWS),--rows "$(MUTANT_ROWS)")

# Verilator and slang on the shipped build
lint:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint_waivers.vlt $(RTL_FILES) --top-module fl_backend
	slang --top fl_backend -Irtl $(RTL_FILES)
	@echo "lint: Verilator and slang passed"

# Yosys structural checks on the whole design
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	@echo "elab: passed"

clean:
	rm -rf $(BUILD)
