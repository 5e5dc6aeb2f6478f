# Directed cases of the bound checkers

# One phase copy flipped at phase 13 and again at phase 0 of the next crossing,
# two upsets in consecutive cycles that the fault model allows, twenty times
TOP_TESTS += top_phase_copy_boundary
.PHONY: run-top_phase_copy_boundary
run-top_phase_copy_boundary: $(TOP_BIN)
	$(TOP_RUN) +test=campaign +crossings=40 \
	  +upset_path=u_ctl.u_phase.u_phase_copy0.value_reg +upset_bit=0 +upset_cycle=13 \
	  +upset_cycle_odd=0 +glitch_kind=-1

# Two different phase copies flipped in consecutive cycles, every ordered pair,
# first at phases 13 and 0 across a crossing boundary, then at phases 6 and 7
# inside a crossing, once in every crossing of a short run
PHASE_COPY_PAIRS := 0,1 0,2 1,0 1,2 2,0 2,1

TOP_TESTS += top_phase_copy_pairs
.PHONY: run-top_phase_copy_pairs
run-top_phase_copy_pairs: $(TOP_BIN)
	@set -e; for cycle in 13 6; do for pair in $(PHASE_COPY_PAIRS); do \
	  first=$${pair%,*}; second=$${pair#*,}; \
	  echo "phase_copy_pairs: copy $$first at phase $$cycle, copy $$second one cycle later"; \
	  $(TOP_RUN) +test=campaign +crossings=40 \
	    +upset_path=u_ctl.u_phase.u_phase_copy$$first.value_reg \
	    +upset_next_path=u_ctl.u_phase.u_phase_copy$$second.value_reg \
	    +upset_bit=0 +upset_cycle=$$cycle +glitch_kind=-1; \
	done; done
