# CRC readback under upsets, hardware resets and mode changes

# Single upsets in bank copies, walker registers and CRC snapshots; two copies
# of one bank bit; resets in mid-pass with an access in the first cycle after
# them; swaps, resyncs, relocks and link resets in mid-pass
CRC_UPSET_NAMES := upset double midpass_reset modes
TOP_TESTS += $(addprefix top_crc_,$(CRC_UPSET_NAMES))
.PHONY: $(addprefix run-top_crc_,$(CRC_UPSET_NAMES))
$(addprefix run-top_crc_,$(CRC_UPSET_NAMES)): run-top_crc_%: $(TOP_BIN)
	$(TOP_RUN) +test=crc_$*
