# SymbiYosys proofs, each job bounded in time and failing unless it passes

.PHONY: formal
formal:
	dv/formal/run.sh

# Directed bench of the register property checker, with the upset pairs that
# the fault model allows. It is built without coverage, because it runs only the
# protection cell and the coverage data of the cell comes from the unit benches.
UNIT_TESTS += tmr_prop

TMR_PROP_DIR   := $(BUILD)/tmr_prop
TMR_PROP_FLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
                  -O2 -j $(JOBS) --build-jobs $(JOBS) -CFLAGS "-O2" -Irtl/common
TMR_PROP_SRC   := rtl/common/aa_tmr_copy.v rtl/common/aa_tmr_reg.v rtl/common/aa_or_tree.v \
                  dv/bind/aa_tmr_reg_prop.sv dv/formal/aa_tmr_reg_tb.sv

.PHONY: run-tmr_prop
run-tmr_prop:
	@echo "tmr_prop: building in $(TMR_PROP_DIR)"
	@mkdir -p $(TMR_PROP_DIR)
	$(VERILATOR) $(TMR_PROP_FLAGS) --top-module aa_tmr_reg_tb -Mdir $(TMR_PROP_DIR) -o tb $(TMR_PROP_SRC)
	@echo "tmr_prop: running"
	$(TMR_PROP_DIR)/tb +verilator+rand+reset+2 +verilator+seed+7

# Deliberate test bugs in copies of the protection cell, each of which the
# checker must catch
.PHONY: tmr_prop-faults
tmr_prop-faults:
	dv/formal/tmr_prop_faults.sh
