# Output path campaign with paired upsets

# Glitch one point of the output path, from the packing logic to the m_valid
# terms, copy resets and staging enables, and upset a control flop of another
# copy in the same or the next cycle, every crossing
VALID_CROSSINGS ?= 2000

TOP_TESTS += top_campaign_valid
.PHONY: run-top_campaign_valid
run-top_campaign_valid: $(TOP_BIN)
	$(TOP_RUN) +test=campaign +aa_glitch +valid_pairs +crossings=$(VALID_CROSSINGS)
