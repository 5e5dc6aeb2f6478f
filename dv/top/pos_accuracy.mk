# Fitted position rows, their accuracy run and residual

POS_DIR    := $(BUILD)/pos
POS_HELPER := $(POS_DIR)/pos_showers
POS_MODEL  := $(addprefix dv/model/,aa_common.c aa_cluster.c aa_network.c aa_exp.c aa_shower.c)
POS_FIT    := dv/scripts/fit_position.py

TOP_TESTS += top_pos_accuracy
.PHONY: run-top_pos_accuracy pos-fit position-residual

# Cluster table of the C model on generated showers
$(POS_HELPER): dv/scripts/pos_showers.c $(POS_MODEL) dv/model/aa_model.h
	@mkdir -p $(POS_DIR)
	$(CC) -O2 -Wall -Idv/model -I$$($(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd \
	  -o $@ dv/scripts/pos_showers.c $(POS_MODEL) -lm

# About a tenth of the clusters of top_accuracy, which already takes a large share of CI
run-top_pos_accuracy: $(TOP_BIN) $(POS_HELPER)
	$(TOP_RUN) +test=pos_accuracy +clusters=10000

# Write dv/tests/cases/pos_fit.bank again
pos-fit: $(POS_HELPER)
	python3 $(POS_FIT) --helper $(POS_HELPER) fit --base dv/tests/cases/random_s1.bank --base-name random_s1 \
	  --out dv/tests/cases/pos_fit.bank

position-residual: $(POS_HELPER)
	python3 $(POS_FIT) --helper $(POS_HELPER) residual --bank dv/tests/cases/pos_fit.bank
