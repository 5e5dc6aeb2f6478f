# Slow control before and across the phase lock

# ID, STATUS and counters read with no strobe, a bank section and the link
# settings loaded before the first strobe, locking and relock strobes in the
# middle of I2C writes and reads, and a START in the first cycle after reset
BRINGUP_NAMES := no_strobe preload lock_write lock_read relock_write relock_read start_first
TOP_TESTS += $(addprefix top_bringup_,$(BRINGUP_NAMES))
.PHONY: $(addprefix run-top_bringup_,$(BRINGUP_NAMES))
$(addprefix run-top_bringup_,$(BRINGUP_NAMES)): run-top_bringup_%: $(TOP_BIN)
	$(TOP_RUN) +test=bringup_$*
