# MAC array bench: aa_l1 and aa_l23 against the reference network
UNIT_TESTS += mac

MAC_DIR := $(BUILD)/mac
MAC_SRC := rtl/common/aa_tmr_copy.v rtl/common/aa_tmr_reg.v rtl/common/aa_or_tree.v rtl/common/aa_requant.v \
           -f rtl/l1/aa_l1.f -f rtl/l23/aa_l23.f dv/bind/aa_l1_chk.sv dv/bind/aa_l23_chk.sv \
           dv/bind/aa_mac_array_chk.sv \
           dv/unit/mac/tb_mac.sv dv/unit/mac/mac_ref.c

.PHONY: run-mac
run-mac:
	@echo "mac: building in $(MAC_DIR)"
	@mkdir -p $(MAC_DIR)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_mac -Mdir $(MAC_DIR)/obj -o tb_mac $(MAC_SRC)
	@echo "mac: running"
	$(MAC_DIR)/obj/tb_mac $(VSIM_RUN)
