# Cluster-position head tests

POS_NAMES := random pm127 edges swap carry padded zero counter
TOP_TESTS += $(addprefix top_pos_,$(POS_NAMES))

# Cluster means of the model for the tallies of these tests
TOP_CPP += dv/top/aa_tb_pos.c
$(TOP_BIN): dv/top/aa_tb_pos.c

.PHONY: $(addprefix run-top_pos_,$(POS_NAMES))
$(addprefix run-top_pos_,$(POS_NAMES)): run-top_pos_%: $(TOP_BIN)
	$(TOP_RUN) +test=pos_$*
