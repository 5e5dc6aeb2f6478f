# Bank swap tests

# A bank write judged in the first, a middle and the last cycle of the
# blocked window after an armed swap, and in the first cycle after it
SWAP_WINDOW_NAMES := first middle last after
TOP_TESTS += $(addprefix top_swap_window_,$(SWAP_WINDOW_NAMES))
.PHONY: $(addprefix run-top_swap_window_,$(SWAP_WINDOW_NAMES))
$(addprefix run-top_swap_window_,$(SWAP_WINDOW_NAMES)): run-top_swap_window_%: $(TOP_BIN)
	$(TOP_RUN) +test=swap_window_$*

# Planted faults on the swap event that the swap check must report
TOP_TESTS += top_swap_check_faults
.PHONY: run-top_swap_check_faults
run-top_swap_check_faults: $(TOP_BIN)
	$(TOP_RUN) +test=swap_check_faults
