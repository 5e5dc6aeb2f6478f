# Bank CRC readback tests

CRC_NAMES := reset load_random load_pm127 snapshot spoil masks slip
TOP_TESTS += $(addprefix top_crc_,$(CRC_NAMES))
.PHONY: $(addprefix run-top_crc_,$(CRC_NAMES))
$(addprefix run-top_crc_,$(CRC_NAMES)): run-top_crc_%: $(TOP_BIN)
	$(TOP_RUN) +test=crc_$*
