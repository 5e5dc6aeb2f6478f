# Banked store bench
UNIT_TESTS += wts

WTS_BUILD := $(BUILD)/wts
# Split the generated C++ finely, so that a mutant copy recompiles only the small files
# that its fault changes, and gcc meets no function of tens of thousands of lines
WTS_FLAGS := --output-split 5000 --output-split-cfuncs 1000
WTS_SOURCES := rtl/common/aa_tmr_copy.v rtl/common/aa_tmr_reg.v rtl/common/aa_or_tree.v \
               -f rtl/wts/aa_wts.f dv/bind/aa_wts_chk.sv dv/bind/aa_wts_backdoor.sv \
               dv/unit/wts/aa_wts_ref.sv dv/unit/wts/tb_wts.sv

.PHONY: run-wts

run-wts:
	@echo "wts: building bench in $(WTS_BUILD)"
	@mkdir -p $(WTS_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) $(WTS_FLAGS) -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-BLKSEQ \
	  -Mdir $(WTS_BUILD)/obj --top-module tb_wts -o Vtb_wts $(WTS_SOURCES)
	@echo "wts: running bench"
	$(WTS_BUILD)/obj/Vtb_wts $(VSIM_RUN)
