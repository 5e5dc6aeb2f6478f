# Directed cases of the bound checkers

# One phase copy flipped at phase 13 and again at phase 0 of the next crossing,
# two upsets in consecutive cycles that the fault model allows, twenty times
TOP_TESTS += top_phase_copy_boundary
.PHONY: run-top_phase_copy_boundary
run-top_phase_copy_boundary: $(TOP_BIN)
	$(TOP_RUN) +test=campaign +crossings=40 \
	  +upset_path=u_ctl.u_phase.u_phase_copy0.value_reg +upset_bit=0 +upset_cycle=13 \
	  +upset_cycle_odd=0 +glitch_kind=-1
