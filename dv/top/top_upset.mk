# Directed m_valid test and the full bank sweep of top_upset_flops

TOP_TESTS += top_glitch_valid_upset
.PHONY: run-top_glitch_valid_upset
run-top_glitch_valid_upset: $(TOP_BIN)
	$(TOP_RUN) +test=glitch_valid_upset

# Every bank bit, outside CI, as SWEEP_PARTS processes that each take every
# SWEEP_PARTS-th flip of one list. upset-sweep-part-K runs part K alone.
SWEEP_PARTS ?= 2
SWEEP_DIR   := $(TOP_DIR)/sweep
.PHONY: upset-sweep

upset-sweep-part-%: $(TOP_BIN)
	@mkdir -p $(SWEEP_DIR)
	@echo "upset sweep: part $* of $(SWEEP_PARTS), log in $(SWEEP_DIR)/part$*.log"
	$(TOP_RUN) +test=upset_flops +bank_bits=0 +flip_parts=$(SWEEP_PARTS) +flip_part=$* \
	  > $(SWEEP_DIR)/part$*.log 2>&1 || { tail -n 20 $(SWEEP_DIR)/part$*.log; exit 1; }
	@grep -h "upset_flops summary" $(SWEEP_DIR)/part$*.log

upset-sweep: $(TOP_BIN)
	$(MAKE) --no-print-directory -j $(SWEEP_PARTS) \
	  $(addprefix upset-sweep-part-,$(shell seq 0 $$(($(SWEEP_PARTS) - 1))))
