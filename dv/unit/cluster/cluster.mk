# Cluster unit test: four clusters with four register-file subsets, then
# the register-file subset alone at the ends of the size range

CLUSTER_SOURCES := rtl/fl_pkg.sv dv/unit/fl_unit_pkg.sv rtl/fl_clock_gate.sv rtl/fl_regfile_slice.sv \
	rtl/fl_regfile_copy.sv rtl/fl_regfile_subset.sv rtl/fl_alu.sv rtl/fl_bru.sv rtl/fl_bypass.sv rtl/fl_cluster.sv \
	dv/unit/cluster/tb_cluster.sv
REGFILE_SOURCES := rtl/fl_pkg.sv rtl/fl_clock_gate.sv rtl/fl_regfile_slice.sv rtl/fl_regfile_copy.sv \
	rtl/fl_regfile_subset.sv dv/unit/cluster/tb_regfile.sv
CLUSTER_SEEDS := 1 2
REGFILE_SIZES := 40 41 128

.PHONY: test-cluster
test-cluster:
	$(call verilate,cluster,tb_cluster,$(CLUSTER_SOURCES),)
	@for seed in $(CLUSTER_SEEDS); do \
		echo "test-cluster: seed $$seed"; \
		$(BUILD)/cluster/Vcluster $(SIM_RUN_FLAGS) +verilator+seed+$$seed || exit 1; \
	done
	$(call verilate,regfile_40,tb_regfile,$(REGFILE_SOURCES),-GSUBSET_SIZE=40)
	$(call verilate,regfile_41,tb_regfile,$(REGFILE_SOURCES),-GSUBSET_SIZE=41)
	$(call verilate,regfile_128,tb_regfile,$(REGFILE_SOURCES),-GSUBSET_SIZE=128)
	@for size in $(REGFILE_SIZES); do \
		for seed in $(CLUSTER_SEEDS); do \
			echo "test-cluster: register file size $$size seed $$seed"; \
			$(BUILD)/regfile_$$size/Vregfile_$$size $(SIM_RUN_FLAGS) +verilator+seed+$$seed || exit 1; \
		done; \
	done

UNIT_TESTS += test-cluster
