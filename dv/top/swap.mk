# Bank swap tests

# A bank write judged in cycles 1, 2, 70, 139, 140 and 141 after an armed
# swap strobe, around and inside the blocked window, and at both ends of
# windows shortened by a relock
SWAP_WINDOW_NAMES := first inside_first middle inside_last last after relock
TOP_TESTS += $(addprefix top_swap_window_,$(SWAP_WINDOW_NAMES))
.PHONY: $(addprefix run-top_swap_window_,$(SWAP_WINDOW_NAMES))
$(addprefix run-top_swap_window_,$(SWAP_WINDOW_NAMES)): run-top_swap_window_%: $(TOP_BIN)
	$(TOP_RUN) +test=swap_window_$*

# Planted faults on the swap event that the swap check must report
TOP_TESTS += top_swap_check_faults
.PHONY: run-top_swap_check_faults
run-top_swap_check_faults: $(TOP_BIN)
	$(TOP_RUN) +test=swap_check_faults

# A two-byte bank constant whose lower byte is refused by the bank rules around
# an armed swap, with lane 0 of the holding register filled by another
# constant: its upper byte must be refused as well, after the swap (torn_swap)
# and after the end of the blocked window (torn_window), and the constant then
# takes a whole write
TORN_NAMES := swap window
TOP_TESTS += $(addprefix top_torn_,$(TORN_NAMES))
.PHONY: $(addprefix run-top_torn_,$(TORN_NAMES))
$(addprefix run-top_torn_,$(TORN_NAMES)): run-top_torn_%: $(TOP_BIN)
	$(TOP_RUN) +test=torn_$*

# The order of a bank constant before the first lock, with an arm and a disarm
# between its bytes (torn_prelock), and across a STOP that the spike filter
# removes, so that the next device address is written as its upper byte
# (torn_spike)
TORN_ORDER_NAMES := prelock spike
TOP_TESTS += $(addprefix top_torn_,$(TORN_ORDER_NAMES))
.PHONY: $(addprefix run-top_torn_,$(TORN_ORDER_NAMES))
$(addprefix run-top_torn_,$(TORN_ORDER_NAMES)): run-top_torn_%: $(TOP_BIN)
	$(TOP_RUN) +test=torn_$*
