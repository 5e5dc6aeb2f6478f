# m_valid path campaign

# Glitch one m_valid term or output enable and upset another copy of the
# output, phase or reset control in the same or the next cycle, every crossing
VALID_CROSSINGS ?= 2000

TOP_TESTS += top_campaign_valid
.PHONY: run-top_campaign_valid
run-top_campaign_valid: $(TOP_BIN)
	$(TOP_RUN) +test=campaign +aa_glitch +valid_pairs +crossings=$(VALID_CROSSINGS)
