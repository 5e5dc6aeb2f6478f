# Data path corner cases and the bank address map

# The log correction at and beyond both clamp edges, exact rounding ties onto
# and past them, quality and saturation flipping in every slot from crossing to
# crossing, and one constant of every bank section written over I2C in traffic
# before a swap
CORNER_NAMES := exp_clamp exp_clamp_round quality_alternate bank_map_i2c
TOP_TESTS += $(addprefix top_,$(CORNER_NAMES))
.PHONY: $(addprefix run-top_,$(CORNER_NAMES))
$(addprefix run-top_,$(CORNER_NAMES)): run-top_%: $(TOP_BIN)
	$(TOP_RUN) +test=$*
