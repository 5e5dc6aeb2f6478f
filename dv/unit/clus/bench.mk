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

# Cluster builder at its layout size, expected clusters from the reference model on padded tables
UNIT_TESTS += clus_reduced

CLUS_REDUCED_DIR  := $(BUILD)/clus_reduced
CLUS_REDUCED_SIZE  = $(call pnr_size,aa_clus)

.PHONY: run-clus_reduced
run-clus_reduced:
	@test -n "$(CLUS_REDUCED_SIZE)" || { echo "clus_reduced: no PNR_SIZE_aa_clus in $(PNR_CONFIG), FAIL"; exit 1; }
	@echo "clus_reduced: building bench in $(CLUS_REDUCED_DIR) with $(CLUS_REDUCED_SIZE)"
	@mkdir -p $(CLUS_REDUCED_DIR)
	$(VERILATOR) $(VSIM_FLAGS) --unroll-count 1 $(addprefix +define+,$(CLUS_REDUCED_SIZE)) -CFLAGS "-I$(CURDIR)/dv/model" \
	  --top-module tb_clus_reduced -Mdir $(CLUS_REDUCED_DIR) -o tb_clus_reduced \
	  -f rtl/clus/aa_clus.f dv/unit/seed/aa_fe_pkg.sv dv/bind/aa_clus_chk.sv \
	  dv/unit/clus/tb_clus_reduced.sv $(FE_MODEL_C)
	@echo "clus_reduced: running"
	$(CLUS_REDUCED_DIR)/tb_clus_reduced $(VSIM_RUN)
