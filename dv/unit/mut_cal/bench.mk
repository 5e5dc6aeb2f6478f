# Cell calibration bench against the reference model
UNIT_TESTS += mut_cal

MUT_CAL_DIR := $(BUILD)/mut_cal
MUT_CAL_SRC := -f rtl/cal/aa_cal.f dv/bind/aa_cal_chk.sv dv/unit/mut_cal/tb_mut_cal.sv \
               $(CURDIR)/dv/unit/mut_cal/mut_cal_ref.c $(CURDIR)/dv/model/aa_common.c \
               $(CURDIR)/dv/model/aa_cluster.c

.PHONY: run-mut_cal
run-mut_cal:
	@echo "mut_cal: building in $(MUT_CAL_DIR)"
	@mkdir -p $(MUT_CAL_DIR)
	$(VERILATOR) $(VSIM_FLAGS) -CFLAGS "-I$(CURDIR)/dv/model" --top-module tb_mut_cal \
	  -Mdir $(MUT_CAL_DIR) -o tb_mut_cal $(MUT_CAL_SRC)
	@echo "mut_cal: running"
	$(MUT_CAL_DIR)/tb_mut_cal $(VSIM_RUN)
