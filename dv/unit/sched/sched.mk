# Cluster scheduler unit test

SCHED_SOURCES := rtl/fl_pkg.sv dv/unit/fl_unit_pkg.sv rtl/fl_wakeup.sv rtl/fl_sched_select.sv rtl/fl_sched_payload_slice.sv rtl/fl_sched_payload.sv \
	rtl/fl_sched_dispatch.sv rtl/fl_sched_state.sv rtl/fl_sched.sv \
	dv/unit/sched/tb_sched.sv
SCHED_SEEDS := 1 2 3

# Builds as depth_cluster: both depth end points and the default, on different clusters
SCHED_BUILDS := 8_1 28_0 32_3

.PHONY: test-sched
test-sched: $(foreach build,$(SCHED_BUILDS),test-sched-$(build))
	@echo "sched: all builds passed"

# One build per depth and cluster, each run on fixed seeds
define sched_build
$$(BUILD)/sched_$(1)/Vsched_$(1): $$(SCHED_SOURCES) dv/unit/sched/sched.mk
	@echo "sched: building SCHED_DEPTH $(word 1,$(subst _, ,$(1))), CLUSTER_ID $(word 2,$(subst _, ,$(1)))"
	$$(call verilate,sched_$(1),tb_sched,$$(SCHED_SOURCES),-GSCHED_DEPTH=$(word 1,$(subst _, ,$(1))) -GCLUSTER_ID=$(word 2,$(subst _, ,$(1))))

.PHONY: test-sched-$(1)
test-sched-$(1): $$(BUILD)/sched_$(1)/Vsched_$(1)
	@set -e; for seed in $$(SCHED_SEEDS); do \
		echo "sched: SCHED_DEPTH $(word 1,$(subst _, ,$(1))), CLUSTER_ID $(word 2,$(subst _, ,$(1))), seed $$$$seed"; \
		$$(BUILD)/sched_$(1)/Vsched_$(1) $$(SIM_RUN_FLAGS) +verilator+seed+$$$$seed; \
	done
endef
$(foreach build,$(SCHED_BUILDS),$(eval $(call sched_build,$(build))))

UNIT_TESTS += test-sched
