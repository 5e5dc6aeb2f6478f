# Seed finder unit bench
UNIT_TESTS += seed

SEED_DIR := $(BUILD)/seed

run-seed:
	@echo "seed: building bench in $(SEED_DIR)"
	@mkdir -p $(SEED_DIR)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_seed -Mdir $(SEED_DIR) -o tb_seed \
	  -f rtl/seed/aa_seed.f dv/unit/seed/aa_fe_ref_pkg.sv dv/bind/aa_seed_chk.sv \
	  dv/unit/seed/tb_seed.sv
	@echo "seed: running"
	$(SEED_DIR)/tb_seed $(VSIM_RUN)
