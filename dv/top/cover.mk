# Control corner cases of the cover points, each repeated ten times

TOP_TESTS += top_cover_control

.PHONY: run-top_cover_control

run-top_cover_control: $(TOP_BIN)
	$(TOP_RUN) +test=cover_control
