# Top-level testbench

# Modules bound into fl_backend, which read its internal signals
TB_BOUND_SOURCES := dv/tb/fl_tb_recover_probe.sv dv/tb/fl_tb_event_probe.sv dv/tb/fl_tb_read_check.sv
TB_SOURCES := $(RTL_FILES) dv/model/fl_ref_model.sv dv/tb/fl_tb_pkg.sv dv/tb/fl_tb_frontend.sv \
	dv/tb/fl_tb_dcache.sv dv/tb/fl_tb_dtlb.sv dv/tb/fl_tb_irq.sv dv/tb/fl_tb_checker.sv \
	$(TB_BOUND_SOURCES) dv/tb/fl_tb_sfence_check.sv dv/tb/tb_top.sv

# The default build runs the long programs and compiles with jobs of its own.
# The sweep builds run short programs and are not optimized.
tb_build_kind = $(if $(filter default,$(1)),top,sweep)

# Builds: the default sizes and the ends of each range, the smallest
# subset with the smallest scheduler, queues and checkpoint count
TB_CONFIGS := default s40d8 s41 s44 s100 s128d32
TB_FLAGS_default :=
TB_FLAGS_s40d8 := -GSUBSET_SIZE=40 -GSCHED_DEPTH=8 -GLQ_DEPTH=16 -GSQ_DEPTH=12 -GNUM_CHECKPOINTS=2
TB_FLAGS_s41 := -GSUBSET_SIZE=41
TB_FLAGS_s44 := -GSUBSET_SIZE=44
TB_FLAGS_s100 := -GSUBSET_SIZE=100
TB_FLAGS_s128d32 := -GSUBSET_SIZE=128 -GSCHED_DEPTH=32

tb_bin = $(BUILD)/tb_$(1)/Vtb_$(1)
TB_BINS := $(foreach config,$(TB_CONFIGS),$(call tb_bin,$(config)))

define tb_config
$(call tb_bin,$(1)): $(TB_SOURCES) $(COVER_TOP_SOURCES)
	@echo "tb: building $(1) $(or $(TB_FLAGS_$(1)),with the default sizes)"
	$$(call verilate,tb_$(1),tb_top,$(TB_SOURCES) $(COVER_TOP_SOURCES),$(TB_FLAGS_$(1)),$(call tb_build_kind,$(1)))
endef
$(foreach config,$(TB_CONFIGS),$(eval $(call tb_config,$(config))))

# Every configuration, built side by side under make -j
.PHONY: tb-build
tb-build: $(TB_BINS)

# Each test waits only for the builds it runs on
tb_programs = $(foreach p,$(1),$(PROG_DIR)/$(p).hex $(if $(filter $(p),$(MACHINE_PROGS)),,$(PROG_DIR)/$(p).trace))
tb_needs = $(foreach config,$(1),$(call tb_bin,$(config))) $(call tb_programs,$(2))

# Programs: every case, and random ALU programs on fixed seeds
TB_CASES := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.S))))
TB_RAND_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20
TB_RAND_PROGS := $(addprefix rand_alu_,$(TB_RAND_SEEDS))
.SECONDARY: $(foreach p,$(TB_RAND_PROGS),$(PROG_DIR)/$(p).S $(PROG_DIR)/$(p).elf)

# Stimulus: bubbles, partial bundles and a busy cache, or a clean run. The testbench takes the
# first of repeated plusargs, so a run's own settings go ahead of these.
TB_STRESS := +fe_bubble=15 +fe_partial=30 +dc_stall=15 +dc_miss=10 +tlb_miss=5
TB_CLEAN := +fe_bubble=0 +fe_partial=0 +dc_stall=0 +dc_miss=0 +tlb_miss=0

# One run as a shell command: $(call tb_job,TEST,CONFIG,RUN,PROGRAM,PLUSARGS)
tb_job = $(call tb_job_line,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip $(4)),$(5))
tb_job_line = 'echo "$(1): $(3) started"; \
	$(call tb_bin,$(2)) $(SIM_RUN_FLAGS) +verilator+quiet +name=$(1)/$(3) +hex=$(PROG_DIR)/$(4).hex \
	$(if $(filter $(4),$(MACHINE_PROGS)),,+trace=$(PROG_DIR)/$(4).trace) $(5) \
	> $(BUILD)/tb_logs/$(1)/$(3).log 2>&1; echo $$? > $(BUILD)/tb_logs/$(1)/$(3).rc'

# Runs in parallel, then every log and the count: $(call tb_execute,TEST,JOBS,RUNS)
tb_execute = rm -rf $(BUILD)/tb_logs/$(1); mkdir -p $(BUILD)/tb_logs/$(1); \
	echo "$(1): $(words $(3)) run(s), $(JOBS) at a time"; \
	printf '%s\n' $(2) | xargs -d '\n' -P $(JOBS) -I{} sh -c {}; \
	passed=0; failed=0; \
	for run in $(3); do \
	  cat $(BUILD)/tb_logs/$(1)/$$run.log; \
	  if [ "$$(cat $(BUILD)/tb_logs/$(1)/$$run.rc 2>/dev/null)" = 0 ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "$(1): $$run failed"; fi; \
	done; \
	echo "$(1): $$passed passed, $$failed failed"; test $$failed -eq 0

# Each case program with a stressed front end and cache
TB_CASE_KNOWN_FAIL := $(PRIV_CASE_KNOWN_FAIL)
define tb_case
.PHONY: top-$(1)
top-$(1): $(call tb_needs,default,$(1))
	@$$(call tb_execute,top-$(1),$$(call tb_job,top-$(1),default,$(1),$(1),$$(TB_STRESS) \
	  $$(TB_CASE_ARGS_$(1)) +seed=1),$(1))
endef
$(foreach p,$(TB_CASES),$(eval $(call tb_case,$(p))))
TOP_TESTS += $(addprefix top-,$(filter-out $(TB_CASE_KNOWN_FAIL),$(TB_CASES)))

# Random ALU programs, each with its own stimulus seed
TB_RAND_JOBS = $(foreach n,$(TB_RAND_SEEDS),$(call tb_job,top-rand-alu,default,rand_alu_$(n), \
	rand_alu_$(n),$(TB_STRESS) +seed=$(n)))
.PHONY: top-rand-alu
top-rand-alu: $(call tb_needs,default,$(TB_RAND_PROGS))
	@$(call tb_execute,top-rand-alu,$(TB_RAND_JOBS),$(TB_RAND_PROGS))
TOP_TESTS += top-rand-alu

# Throughput with an all-hit cache and full bundles. A run below its target fails.
TB_IPC_JOBS = $(call tb_job,top-ipc,default,ipc_kernel,ipc_kernel,$(TB_CLEAN) +ipc_target=500)
.PHONY: top-ipc
top-ipc: $(call tb_needs,default,ipc_kernel)
	@$(call tb_execute,top-ipc,$(TB_IPC_JOBS),ipc_kernel)
TOP_TESTS += top-ipc

# The same run against 9.0, which no 8-wide commit can reach. The test passes
# only if the checker fails the run on that target and on nothing else.
TB_IPC_MISS_JOBS = $(call tb_job,top-ipc-miss,default,ipc_kernel,ipc_kernel,$(TB_CLEAN) +ipc_target=900)
.PHONY: top-ipc-miss
top-ipc-miss: $(call tb_needs,default,ipc_kernel)
	@if { $(call tb_execute,top-ipc-miss,$(TB_IPC_MISS_JOBS),ipc_kernel); }; then \
	  echo "top-ipc-miss: the run passed with its target missed"; echo "top-ipc-miss: FAIL"; exit 1; \
	fi; \
	log=$(BUILD)/tb_logs/top-ipc-miss/ipc_kernel.log; \
	if ! grep -q ': ERROR at cycle [0-9]*: ipc target 9.00 missed' $$log || \
	    ! grep -q ': FAILED with 1 errors' $$log; then \
	  echo "top-ipc-miss: the run did not fail on its missed target alone"; echo "top-ipc-miss: FAIL"; exit 1; \
	fi; \
	echo "top-ipc-miss: PASS"
TOP_TESTS += top-ipc-miss

# The same kind of kernel with a PC-relative address (AUIPC and ADDI) in every 8
# and every 32 instructions, evenly and unevenly spaced. Each AUIPC takes a
# checkpoint and ends its group. The IPC is reported, with no target.
TB_IPC_AUIPC_JOBS = $(foreach p,$(IPC_AUIPC_PROGS),$(call tb_job,top-ipc-auipc,default,$(p),$(p), \
	$(TB_CLEAN)))
.PHONY: top-ipc-auipc
top-ipc-auipc: $(call tb_needs,default,$(IPC_AUIPC_PROGS))
	@$(call tb_execute,top-ipc-auipc,$(TB_IPC_AUIPC_JOBS),$(IPC_AUIPC_PROGS))
TOP_TESTS += top-ipc-auipc

# Cluster balance on the kernel that starves a cluster without the window bias
TB_UNBALANCE_JOBS = $(call tb_job,top-unbalance,default,unbalance_kernel,unbalance_kernel, \
	$(TB_CLEAN))
.PHONY: top-unbalance
top-unbalance: $(call tb_needs,default,unbalance_kernel)
	@$(call tb_execute,top-unbalance,$(TB_UNBALANCE_JOBS),unbalance_kernel)
TOP_TESTS += top-unbalance

# Reset in mid-traffic and a full rerun. Every run also checks the bundle
# offered in the first cycle after each reset.
TB_RESET_JOBS = \
	$(call tb_job,top-reset,default,rand_alu_3,rand_alu_3,$(TB_STRESS) +reset_at=300 +seed=2) \
	$(call tb_job,top-reset,default,ipc_kernel,ipc_kernel,$(TB_CLEAN) +reset_at=700) \
	$(call tb_job,top-reset,default,chain_cross,chain_cross,$(TB_STRESS) +reset_at=200 \
	  +reset_cycles=1 +seed=3)
.PHONY: top-reset
top-reset: $(call tb_needs,default,rand_alu_3 ipc_kernel chain_cross)
	@$(call tb_execute,top-reset,$(TB_RESET_JOBS),rand_alu_3 ipc_kernel chain_cross)
TOP_TESTS += top-reset

# Random initial state of every register, on several seeds
TB_INIT_SEEDS := 11 12 13
TB_INIT_PROGS := one_subset c_mix rand_alu_4
TB_INIT_RUNS := $(foreach s,$(TB_INIT_SEEDS),$(addsuffix _$(s),$(TB_INIT_PROGS)))
TB_INIT_JOBS = $(foreach s,$(TB_INIT_SEEDS),$(foreach p,$(TB_INIT_PROGS), \
	$(call tb_job,top-rand-init,default,$(p)_$(s),$(p),$(TB_STRESS) +seed=$(s) \
	  +verilator+rand+reset+2 +verilator+seed+$(s))))
.PHONY: top-rand-init
top-rand-init: $(call tb_needs,default,$(TB_INIT_PROGS))
	@$(call tb_execute,top-rand-init,$(TB_INIT_JOBS),$(TB_INIT_RUNS))
TOP_TESTS += top-rand-init

# A fetch fault in the middle of a loop ends commit with its trap. The run
# takes the PC from the environment.
TB_FETCH_FAULT_JOBS = $(call tb_job,top-fetch-fault,default,chain_local,chain_local, \
	$(TB_STRESS) +fetch_fault_pc=$$FAULT_PC +stop_at_trap=12)
.PHONY: top-fetch-fault
top-fetch-fault: $(call tb_needs,default,chain_local)
	@FAULT_PC=$$(sed -n 300p $(PROG_DIR)/chain_local.trace | cut -d' ' -f1); export FAULT_PC; \
	$(call tb_execute,top-fetch-fault,$(TB_FETCH_FAULT_JOBS),chain_local)
TOP_TESTS += top-fetch-fault

# Size sweeps, a few programs each, cut to their first instructions against
# the golden trace
TB_SWEEP_LENGTH := 800
TB_SWEEP_PROGS := one_subset dyadic_same rand_alu_5
tb_sweep_jobs = $(foreach p,$(TB_SWEEP_PROGS),$(call tb_job,top-sweep-$(1),$(1),$(p),$(p), \
	$(TB_STRESS) +seed=3 +stop_after=$(TB_SWEEP_LENGTH)))
define tb_sweep
.PHONY: top-sweep-$(1)
top-sweep-$(1): $(call tb_needs,$(1),$(TB_SWEEP_PROGS))
	@$$(call tb_execute,top-sweep-$(1),$$(call tb_sweep_jobs,$(1)),$(TB_SWEEP_PROGS))
endef
$(foreach config,$(filter-out default,$(TB_CONFIGS)),$(eval $(call tb_sweep,$(config))))
TOP_TESTS += $(addprefix top-sweep-,$(filter-out default,$(TB_CONFIGS)))

# Tests of units that are not built yet
TB_LSU_JOBS = $(foreach p,mem_ldst mem_amo,$(call tb_job,top-lsu-stress,default,$(p),$(p), \
	+fe_bubble=5 +dc_stall=30 +dc_miss=40 +dc_miss_latency=60 +tlb_miss=20 +seed=5))
TB_PAGE_FAULT_JOBS = $(call tb_job,top-page-fault,default,mem_ldst,mem_ldst, \
	  $(TB_STRESS) +tlb_fault_page=$$FAULT_PAGE +stop_at_trap=13) \
	$(call tb_job,top-page-fault,default,rand_mix_3,rand_mix_3, \
	  $(TB_STRESS) +tlb_fault_page=$$MIX_FAULT_PAGE +stop_at_trap=13 +seed=6)

# The second reset waits until the cache holds four requests, and the cache
# answers with noise during reset and in the cycle after it
TB_RESET_MISS_JOBS = \
	$(call tb_job,top-reset-miss,default,mem_ldst,mem_ldst, \
	  +dc_miss=90 +dc_miss_latency=200 +reset_at=120 +reset_outstanding=4 +dc_reset_noise=1) \
	$(call tb_job,top-reset-miss,default,rand_mix_2,rand_mix_2, \
	  +dc_miss=60 +dc_miss_latency=150 +reset_at=400 +reset_outstanding=4 \
	  +reset_cycles=1 +dc_reset_noise=1 +seed=7 $(TB_STRESS))

.PHONY: top-lsu-stress top-page-fault top-reset-miss
top-lsu-stress: $(call tb_needs,default,mem_ldst mem_amo)
	@$(call tb_execute,top-lsu-stress,$(TB_LSU_JOBS),mem_ldst mem_amo)

# The page of a program's data symbol faults, so its first access there traps
tb_fault_page = $$(printf '%x' $$((0x$$($(patsubst %gcc,%nm,$(RISCV_CC)) $(PROG_DIR)/$(1).elf | \
	awk '$$3 == "$(2)" {print $$1}') >> 12)))
top-page-fault: $(call tb_needs,default,mem_ldst rand_mix_3)
	@FAULT_PAGE=$(call tb_fault_page,mem_ldst,table); export FAULT_PAGE; \
	MIX_FAULT_PAGE=$(call tb_fault_page,rand_mix_3,region_b); export MIX_FAULT_PAGE; \
	$(call tb_execute,top-page-fault,$(TB_PAGE_FAULT_JOBS),mem_ldst rand_mix_3)

top-reset-miss: $(call tb_needs,default,mem_ldst rand_mix_2)
	@$(call tb_execute,top-reset-miss,$(TB_RESET_MISS_JOBS),mem_ldst rand_mix_2)

# Random mixed programs on a busy cache: misses, stalls, bank conflicts with
# fewer banks, out-of-order answers and DTLB misses
TB_RAND_MEM_STRESS := +fe_bubble=10 +fe_partial=20 +dc_stall=20 +dc_miss=25 \
	+dc_miss_latency=80 +dc_hit_latency=4 +tlb_miss=10
TB_RAND_MEM_JOBS = $(foreach n,$(RAND_MIX_SEEDS),$(call tb_job,top-rand-mem,default,rand_mix_$(n), \
	rand_mix_$(n),$(TB_RAND_MEM_STRESS) +dc_banks=$(word $(n),8 4 2 1 8 4 2 1) +seed=$(n)))
.PHONY: top-rand-mem
top-rand-mem: $(call tb_needs,default,$(RAND_MIX_PROGS))
	@$(call tb_execute,top-rand-mem,$(TB_RAND_MEM_JOBS),$(RAND_MIX_PROGS))

# The same with chosen mispredicts, so wrong-path accesses are killed
TB_RAND_MEM_WRONG_PROGS := rand_mix_5 rand_mix_6 rand_mix_7 rand_mix_8
TB_RAND_MEM_WRONG_JOBS = $(foreach p,$(TB_RAND_MEM_WRONG_PROGS), \
	$(call tb_job,top-rand-mem-wrong-path,default,$(p),$(p), \
	  $(TB_RAND_MEM_STRESS) +mispredict=10 +seed=21))
.PHONY: top-rand-mem-wrong-path
top-rand-mem-wrong-path: $(call tb_needs,default,$(TB_RAND_MEM_WRONG_PROGS))
	@$(call tb_execute,top-rand-mem-wrong-path,$(TB_RAND_MEM_WRONG_JOBS),$(TB_RAND_MEM_WRONG_PROGS))

# The smallest load and store queues (16 and 12 entries) under the same traffic
TB_SWEEP_MEM_PROGS := mem_ldst mem_forward rand_mix_1 rand_mix_4
# Seed 2 of mem_forward marks several loads at once, and the oldest mark must
# reach the ROB before the store that caused it completes.
TB_SWEEP_MEM_JOBS = $(foreach p,$(TB_SWEEP_MEM_PROGS),$(call tb_job,top-sweep-mem-s40d8,s40d8, \
	$(p),$(p),$(TB_RAND_MEM_STRESS) +seed=9 +stop_after=2000)) \
	$(call tb_job,top-sweep-mem-s40d8,s40d8,mem_forward_seed_2,mem_forward, \
	  $(TB_RAND_MEM_STRESS) +seed=2 +stop_after=2000)
.PHONY: top-sweep-mem-s40d8
top-sweep-mem-s40d8: $(call tb_needs,s40d8,$(TB_SWEEP_MEM_PROGS))
	@$(call tb_execute,top-sweep-mem-s40d8,$(TB_SWEEP_MEM_JOBS),$(TB_SWEEP_MEM_PROGS) mem_forward_seed_2)

# Committed loads per cycle on independent loads with an all-hit cache. A run
# below the plan's figure of four fails, and this one stands on the known-fail list.
TB_LOAD_RATE_JOBS = $(call tb_job,top-load-rate,default,mem_load_rate,mem_load_rate, \
	$(TB_CLEAN) +dc_hit_latency=1 +load_rate_target=400)
.PHONY: top-load-rate
top-load-rate: $(call tb_needs,default,mem_load_rate)
	@$(call tb_execute,top-load-rate,$(TB_LOAD_RATE_JOBS),mem_load_rate)

# A committed store must reach the cache while loads take every lane. The
# bound is four times the drain age after which a lane is forced.
TB_STORE_DRAIN_JOBS = $(call tb_job,top-store-drain,default,lsu_store_then_spin, \
	lsu_store_then_spin,$(TB_CLEAN) +store_bound=64)
.PHONY: top-store-drain
top-store-drain: $(call tb_needs,default,lsu_store_then_spin)
	@$(call tb_execute,top-store-drain,$(TB_STORE_DRAIN_JOBS),lsu_store_then_spin)

# Forwarding programs with an all-hit cache answering in one cycle, and on a
# busy cache with eight banks and with one. The short ones run again with
# half of the branches mispredicted, so that wrong-path stores are killed.
TB_FORWARD_PROGS := mem_fwd_merge mem_fwd_partial mem_split mem_sizes mem_order
TB_FORWARD_WRONG_PROGS := $(filter-out mem_sizes,$(TB_FORWARD_PROGS))
TB_FORWARD_RUNS := $(foreach p,$(TB_FORWARD_PROGS),$(p)_hit $(p)_banks_8 $(p)_banks_1) \
	$(addsuffix _wrong_path,$(TB_FORWARD_WRONG_PROGS))
TB_FORWARD_JOBS = $(foreach p,$(TB_FORWARD_PROGS), \
	$(call tb_job,top-lsu-forward,default,$(p)_hit,$(p),$(TB_CLEAN) +dc_hit_latency=1) \
	$(call tb_job,top-lsu-forward,default,$(p)_banks_8,$(p),$(TB_RAND_MEM_STRESS) +dc_banks=8 +seed=11) \
	$(call tb_job,top-lsu-forward,default,$(p)_banks_1,$(p),$(TB_RAND_MEM_STRESS) +dc_banks=1 +seed=12)) \
	$(foreach p,$(TB_FORWARD_WRONG_PROGS),$(call tb_job,top-lsu-forward,default,$(p)_wrong_path,$(p), \
	  $(TB_RAND_MEM_STRESS) +mispredict=50 +seed=14))
.PHONY: top-lsu-forward
top-lsu-forward: $(call tb_needs,default,$(TB_FORWARD_PROGS))
	@$(call tb_execute,top-lsu-forward,$(TB_FORWARD_JOBS),$(TB_FORWARD_RUNS))

# The same programs with the smallest load and store queues. Each runs to its
# end except mem_sizes, which stops after its first pass over every store size
# because the unoptimized build takes four minutes for both.
TB_SWEEP_FORWARD_JOBS = $(foreach p,$(TB_FORWARD_PROGS),$(call tb_job,top-sweep-forward-s40d8,s40d8, \
	$(p),$(p),$(TB_RAND_MEM_STRESS) +seed=13 $(if $(filter mem_sizes,$(p)),+stop_after=1250)))
.PHONY: top-sweep-forward-s40d8
top-sweep-forward-s40d8: $(call tb_needs,s40d8,$(TB_FORWARD_PROGS))
	@$(call tb_execute,top-sweep-forward-s40d8,$(TB_SWEEP_FORWARD_JOBS),$(TB_FORWARD_PROGS))

# AMO and SC data parts that end a group, so that their address parts wait in
# rename behind live checkpoints or a full SQ. Each run prints how often that
# happened, as counted at the LSU's ports.
TB_AMO_CUT_PROG := lsu_amo_group_cut
TB_AMO_CUT_RUNS := amo_cut_hit amo_cut_miss amo_cut_busy amo_cut_s40d8 amo_cut_s128d32
TB_AMO_CUT_ARGS := +data_part_report
TB_AMO_CUT_JOBS = \
	$(call tb_job,top-amo-cut,default,amo_cut_hit,$(TB_AMO_CUT_PROG),+dc_hit_latency=1 $(TB_CLEAN) \
	  $(TB_AMO_CUT_ARGS)) \
	$(call tb_job,top-amo-cut,default,amo_cut_miss,$(TB_AMO_CUT_PROG),+dc_miss=60 +dc_miss_latency=120 \
	  $(TB_CLEAN) $(TB_AMO_CUT_ARGS) +seed=2) \
	$(call tb_job,top-amo-cut,default,amo_cut_busy,$(TB_AMO_CUT_PROG),+dc_banks=1 $(TB_RAND_MEM_STRESS) \
	  $(TB_AMO_CUT_ARGS) +seed=3) \
	$(call tb_job,top-amo-cut,s40d8,amo_cut_s40d8,$(TB_AMO_CUT_PROG),+dc_miss=30 $(TB_CLEAN) \
	  $(TB_AMO_CUT_ARGS) +seed=4) \
	$(call tb_job,top-amo-cut,s128d32,amo_cut_s128d32,$(TB_AMO_CUT_PROG),$(TB_CLEAN) \
	  $(TB_AMO_CUT_ARGS) +seed=5)
.PHONY: top-amo-cut
top-amo-cut: $(call tb_needs,default s40d8 s128d32,$(TB_AMO_CUT_PROG))
	@$(call tb_execute,top-amo-cut,$(TB_AMO_CUT_JOBS),$(TB_AMO_CUT_RUNS))

# Random memory-ordering programs on a busy cache with eight, two and one
# banks, the last two seeds with chosen mispredicts, and the first two again
# on the smallest load and store queues
TB_RAND_ORDER_SMALL := $(addprefix rand_order_,1 2)
TB_RAND_ORDER_RUNS := $(RAND_ORDER_PROGS) $(addsuffix _s40d8,$(TB_RAND_ORDER_SMALL))
TB_RAND_ORDER_JOBS = $(foreach n,$(RAND_ORDER_SEEDS),$(call tb_job,top-rand-order,default,rand_order_$(n), \
	  rand_order_$(n),$(TB_RAND_MEM_STRESS) +dc_banks=$(word $(n),8 2 1 8 2 1) \
	  $(if $(filter 5 6,$(n)),+mispredict=20) +fe_diverge_ok=1 +seed=$(n))) \
	$(foreach p,$(TB_RAND_ORDER_SMALL),$(call tb_job,top-rand-order,s40d8,$(p)_s40d8,$(p), \
	  $(TB_RAND_MEM_STRESS) +fe_diverge_ok=1 +seed=7))
.PHONY: top-rand-order
top-rand-order: $(call tb_needs,default,$(RAND_ORDER_PROGS)) $(call tb_bin,s40d8)
	@$(call tb_execute,top-rand-order,$(TB_RAND_ORDER_JOBS),$(TB_RAND_ORDER_RUNS))

# Memory targets in make test
TOP_TESTS += top-lsu-stress top-page-fault top-reset-miss top-rand-mem top-rand-mem-wrong-path \
	top-sweep-mem-s40d8 top-store-drain \
	top-lsu-forward top-sweep-forward-s40d8 top-amo-cut top-rand-order

# Expected failures, each with its reason, reported by test-known
TB_KNOWN_FAIL := top-load-rate
TB_REASON_top-load-rate := the LQ holds each load too long for 4 committed loads per cycle
KNOWN_FAIL_TESTS := $(TB_KNOWN_FAIL) $(RECOVER_KNOWN_FAIL) $(PRIV_KNOWN_FAIL) $(LSU_TOP_KNOWN_FAIL) \
	$(RELEASE_KNOWN_FAIL) $(RESOLVE_KNOWN_FAIL)

.PHONY: test-known
test-known:
	@mkdir -p $(BUILD)/tb_known
	@status=0; $(foreach t,$(KNOWN_FAIL_TESTS),if $(MAKE) --no-print-directory $(t) \
	  > $(BUILD)/tb_known/$(t).log 2>&1; then echo "test-known: $(t) passes now"; \
	elif grep -q ': FAILED' $(BUILD)/tb_known/$(t).log; then \
	  echo "test-known: $(t) fails as expected, because $(TB_REASON_$(t))"; \
	else echo "test-known: $(t) stopped before a checker verdict"; status=1; fi;) \
	echo "test-known: $(words $(KNOWN_FAIL_TESTS)) expected failures run, logs in $(BUILD)/tb_known"; \
	exit $$status
