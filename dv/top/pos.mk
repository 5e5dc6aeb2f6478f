# Cluster-position head tests

POS_NAMES := random pm127 edges swap carry padded zero counter
TOP_TESTS += $(addprefix top_pos_,$(POS_NAMES))

.PHONY: $(addprefix run-top_pos_,$(POS_NAMES))
$(addprefix run-top_pos_,$(POS_NAMES)): run-top_pos_%: $(TOP_BIN)
	$(TOP_RUN) +test=pos_$*
