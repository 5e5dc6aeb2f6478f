# Cluster builder unit bench, expected clusters from the reference model
UNIT_TESTS += clus

CLUS_DIR := $(BUILD)/clus

run-clus:
	@echo "clus: building bench in $(CLUS_DIR)"
	@mkdir -p $(CLUS_DIR)
	$(VERILATOR) $(VSIM_FLAGS) -CFLAGS "-I$(CURDIR)/dv/model" --top-module tb_clus -Mdir $(CLUS_DIR) -o tb_clus \
	  -f rtl/clus/aa_clus.f dv/unit/seed/aa_fe_pkg.sv dv/bind/aa_clus_chk.sv \
	  dv/unit/clus/tb_clus.sv $(FE_MODEL_C)
	@echo "clus: running"
	$(CLUS_DIR)/tb_clus $(VSIM_RUN)
