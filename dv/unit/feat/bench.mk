# Feature extraction unit bench, default and AA_NO_SHAPE builds, expected features from the reference model
UNIT_TESTS += feat feat_no_shape

# Keep the bench loops rolled, which cuts the C++ build time by half
FEAT_FLAGS   := --unroll-count 1 -CFLAGS "-I$(CURDIR)/dv/model"
FEAT_SOURCES = -f rtl/feat/aa_feat.f dv/bind/aa_feat_chk.sv dv/unit/feat/tb_feat.sv $(FE_MODEL_C)

.PHONY: run-feat run-feat_no_shape
run-feat:
	@echo "feat: building the default build"
	@mkdir -p $(BUILD)/feat
	$(VERILATOR) $(VSIM_FLAGS) $(FEAT_FLAGS) --top-module tb_feat --Mdir $(BUILD)/feat/default $(FEAT_SOURCES)
	@echo "feat: running the default build"
	$(BUILD)/feat/default/Vtb_feat $(VSIM_RUN)

run-feat_no_shape:
	@echo "feat_no_shape: building the AA_NO_SHAPE build"
	@mkdir -p $(BUILD)/feat
	$(VERILATOR) $(VSIM_FLAGS) $(FEAT_FLAGS) +define+AA_NO_SHAPE -CFLAGS -DAA_NO_SHAPE --top-module tb_feat \
	  --Mdir $(BUILD)/feat/no_shape $(FEAT_SOURCES)
	@echo "feat_no_shape: running the AA_NO_SHAPE build"
	$(BUILD)/feat/no_shape/Vtb_feat $(VSIM_RUN)

# Feature extraction at its layout size, padded to the cells of the reference model
UNIT_TESTS += feat_reduced

FEAT_REDUCED_SIZE = $(call pnr_size,aa_feat)

.PHONY: run-feat_reduced
run-feat_reduced:
	@test -n "$(FEAT_REDUCED_SIZE)" || { echo "feat_reduced: no PNR_SIZE_aa_feat in $(PNR_CONFIG), FAIL"; exit 1; }
	@echo "feat_reduced: building the layout size $(FEAT_REDUCED_SIZE)"
	@mkdir -p $(BUILD)/feat
	$(VERILATOR) $(VSIM_FLAGS) $(FEAT_FLAGS) $(addprefix +define+,$(FEAT_REDUCED_SIZE)) --top-module tb_feat \
	  --Mdir $(BUILD)/feat/reduced $(FEAT_SOURCES)
	@echo "feat_reduced: running the layout size"
	$(BUILD)/feat/reduced/Vtb_feat $(VSIM_RUN)
