# Control unit bench
UNIT_TESTS += ctl

CTL_BUILD := $(BUILD)/ctl
# Split the generated C++ finely, so that a mutant copy recompiles only the small files
# that its fault changes
CTL_FLAGS := --output-split 5000 --output-split-cfuncs 1000
CTL_SOURCES := rtl/common/aa_tmr_copy.v rtl/common/aa_vote.v rtl/common/aa_tmr_reg.v rtl/common/aa_sync.v \
               rtl/common/aa_or_tree.v $(shell cat rtl/ctl/aa_ctl.f) rtl/out/aa_out.v \
               dv/unit/ctl/aa_ctl_ref.sv dv/bind/aa_ctl_chk.sv dv/bind/aa_out_chk.sv dv/unit/ctl/aa_ctl_tb.sv

.PHONY: run-ctl

run-ctl:
	@echo "ctl: building bench"
	@mkdir -p $(CTL_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) -j 2 --build-jobs 2 $(CTL_FLAGS) -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
	  -Wno-UNUSEDPARAM -Wno-BLKSEQ -Wno-INITIALDLY -Idv/bind \
	  --Mdir $(CTL_BUILD)/obj --top-module aa_ctl_tb -o Vaa_ctl_tb $(CTL_SOURCES)
	@echo "ctl: running bench"
	$(CTL_BUILD)/obj/Vaa_ctl_tb $(VSIM_RUN)
