# Line, branch and cover-point coverage

COVER_DIR := dv/coverage
COVER_LSU_SOURCES := $(COVER_DIR)/fl_lsu_cover.sv $(COVER_DIR)/fl_lsu_pipe_cover.sv
COVER_RENAME_SOURCES := $(COVER_DIR)/fl_rename_cover.sv
COVER_ROB_SOURCES := $(COVER_DIR)/fl_rob_cover.sv
COVER_TOP_SOURCES := $(COVER_LSU_SOURCES) $(COVER_RENAME_SOURCES) $(COVER_ROB_SOURCES)
COVERAGE_OUT := $(BUILD)/coverage
COVERAGE_LINE_TARGET := 90
COVERAGE_BRANCH_TARGET := 90
VERILATOR_COVERAGE ?= verilator_coverage

# Keep the formal wrappers' random runs out of the figures
formal-sim-%: COVERAGE_DATA = $(COVERAGE_OUT)/formal

coverage: test
	@ls $(COVERAGE_DATA)/*.dat > /dev/null 2>&1 || { echo "coverage: no data in $(COVERAGE_DATA)"; exit 1; }
	@echo "coverage: merging $$(ls $(COVERAGE_DATA) | wc -l) data files of this run"
	$(VERILATOR_COVERAGE) --write $(COVERAGE_OUT)/merged.dat $(COVERAGE_DATA)/*.dat
	$(VERILATOR_COVERAGE) --write-info $(COVERAGE_OUT)/merged.info $(COVERAGE_OUT)/merged.dat
	@rm -rf $(COVERAGE_OUT)/annotated
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_OUT)/annotated --annotate-min 1 $(COVERAGE_OUT)/merged.dat \
		> /dev/null
	$(PYTHON) $(COVER_DIR)/coverage_report.py --info $(COVERAGE_OUT)/merged.info \
		--data $(COVERAGE_OUT)/merged.dat --exclusions $(COVER_DIR)/exclusions.tsv \
		--line-target $(COVERAGE_LINE_TARGET) --branch-target $(COVERAGE_BRANCH_TARGET) \
		--known $(COVER_DIR)/known_misses.tsv --rtl "$(RTL_FILES)" --report $(COVERAGE_OUT)/report.txt \
		$(COVER_TOP_SOURCES)
# Drop the data of earlier runs, which no later merge reads
	@find $(COVERAGE_OUT)/data -mindepth 1 -maxdepth 1 ! -name $(COVERAGE_RUN) -exec rm -rf {} +
