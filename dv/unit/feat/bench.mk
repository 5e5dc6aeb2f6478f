# Feature extraction unit bench, default and AA_NO_SHAPE builds
UNIT_TESTS += feat

# Keep the bench loops rolled, which cuts the C++ build time by half
FEAT_FLAGS   := --unroll-count 1
FEAT_SOURCES := -f rtl/feat/aa_feat.f dv/bind/aa_feat_chk.sv dv/unit/feat/tb_feat.sv

.PHONY: run-feat
run-feat:
	@echo "feat: building the default build"
	@mkdir -p $(BUILD)/feat
	$(VERILATOR) $(VSIM_FLAGS) $(FEAT_FLAGS) --top-module tb_feat --Mdir $(BUILD)/feat/default $(FEAT_SOURCES)
	@echo "feat: running the default build"
	$(BUILD)/feat/default/Vtb_feat $(VSIM_RUN)
	@echo "feat: building the AA_NO_SHAPE build"
	$(VERILATOR) $(VSIM_FLAGS) $(FEAT_FLAGS) +define+AA_NO_SHAPE --top-module tb_feat --Mdir $(BUILD)/feat/no_shape \
	  $(FEAT_SOURCES)
	@echo "feat: running the AA_NO_SHAPE build"
	$(BUILD)/feat/no_shape/Vtb_feat $(VSIM_RUN)
