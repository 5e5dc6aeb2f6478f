# m_valid glitch on one copy with an upset of another copy's m_valid state

TOP_TESTS += top_glitch_valid_upset
.PHONY: run-top_glitch_valid_upset
run-top_glitch_valid_upset: $(TOP_BIN)
	$(TOP_RUN) +test=glitch_valid_upset
