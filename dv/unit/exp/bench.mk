# Exponential stage bench: exhaustive factor sweep and energy results against the C reference
UNIT_TESTS += exp exp_no_exp

EXP_DIR := $(BUILD)/exp
EXP_SRC := -Irtl/exp -f rtl/exp/aa_exp.f rtl/common/aa_delay.v dv/bind/aa_exp_chk.sv \
           dv/unit/exp/tb_exp.sv $(CURDIR)/dv/unit/exp/exp_ref.c

.PHONY: run-exp run-exp_no_exp
run-exp:
	@echo "exp: checking that the committed constant tables match their generator"
	@mkdir -p $(EXP_DIR)
	python3 rtl/exp/gen_exp_tables.py --output $(EXP_DIR)/aa_exp_tables.vh
	cmp rtl/exp/aa_exp_tables.vh $(EXP_DIR)/aa_exp_tables.vh
	@echo "exp: building the default build in $(EXP_DIR)/default"
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_exp -Mdir $(EXP_DIR)/default -o tb_exp $(EXP_SRC)
	@echo "exp: running"
	$(EXP_DIR)/default/tb_exp $(VSIM_RUN)

run-exp_no_exp:
	@echo "exp_no_exp: building the AA_NO_EXP build in $(EXP_DIR)/no_exp"
	@mkdir -p $(EXP_DIR)
	$(VERILATOR) $(VSIM_FLAGS) +define+AA_NO_EXP --top-module tb_exp -Mdir $(EXP_DIR)/no_exp -o tb_exp $(EXP_SRC)
	@echo "exp_no_exp: running"
	$(EXP_DIR)/no_exp/tb_exp $(VSIM_RUN)
