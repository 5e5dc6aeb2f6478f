# Seed finder unit bench, expected seeds from the reference model
UNIT_TESTS += seed

SEED_DIR   := $(BUILD)/seed
# Model sources for the seeding, clustering and feature benches
FE_MODEL_C := $(addprefix $(CURDIR)/dv/model/,aa_common.c aa_cluster.c aa_network.c aa_exp.c aa_unit_fe.c)

run-seed:
	@echo "seed: building bench in $(SEED_DIR)"
	@mkdir -p $(SEED_DIR)
	$(VERILATOR) $(VSIM_FLAGS) -CFLAGS "-I$(CURDIR)/dv/model" --top-module tb_seed -Mdir $(SEED_DIR) -o tb_seed \
	  -f rtl/seed/aa_seed.f dv/unit/seed/aa_fe_pkg.sv dv/bind/aa_seed_chk.sv \
	  dv/unit/seed/tb_seed.sv $(FE_MODEL_C)
	@echo "seed: running"
	$(SEED_DIR)/tb_seed $(VSIM_RUN)

# Seed finder at its layout size, expected seeds from the reference model on padded tables
UNIT_TESTS += seed_reduced

SEED_REDUCED_DIR  := $(BUILD)/seed_reduced
SEED_REDUCED_SIZE  = $(call pnr_size,aa_seed)

.PHONY: run-seed_reduced
run-seed_reduced:
	@test -n "$(SEED_REDUCED_SIZE)" || { echo "seed_reduced: no PNR_SIZE_aa_seed in $(PNR_CONFIG), FAIL"; exit 1; }
	@echo "seed_reduced: building bench in $(SEED_REDUCED_DIR) with $(SEED_REDUCED_SIZE)"
	@mkdir -p $(SEED_REDUCED_DIR)
	$(VERILATOR) $(VSIM_FLAGS) --unroll-count 1 $(addprefix +define+,$(SEED_REDUCED_SIZE)) -CFLAGS "-I$(CURDIR)/dv/model" \
	  --top-module tb_seed_reduced -Mdir $(SEED_REDUCED_DIR) -o tb_seed_reduced \
	  -f rtl/seed/aa_seed.f dv/unit/seed/aa_fe_pkg.sv dv/bind/aa_seed_chk.sv \
	  dv/unit/seed/tb_seed_reduced.sv $(FE_MODEL_C)
	@echo "seed_reduced: running"
	$(SEED_REDUCED_DIR)/tb_seed_reduced $(VSIM_RUN)
