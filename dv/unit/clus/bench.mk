# Cluster builder unit bench
UNIT_TESTS += clus

CLUS_DIR := $(BUILD)/clus

run-clus:
	@echo "clus: building bench in $(CLUS_DIR)"
	@mkdir -p $(CLUS_DIR)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_clus -Mdir $(CLUS_DIR) -o tb_clus \
	  -f rtl/clus/aa_clus.f dv/unit/seed/aa_fe_ref_pkg.sv dv/bind/aa_clus_chk.sv \
	  dv/unit/clus/tb_clus.sv
	@echo "clus: running"
	$(CLUS_DIR)/tb_clus $(VSIM_RUN)
