# Hardware reset tests

# top_reset_counters runs once per seed in RESET_SEEDS, each from its own
# random initial state. The seed follows the common run options and replaces
# theirs. CI runs seed 7, and FULL=1 runs seeds 3, 7 and 11.
RESET_SEEDS ?= $(if $(FULL),3 7 11,7)

TOP_TESTS += top_reset_counters top_reset_ports

.PHONY: run-top_reset_counters run-top_reset_ports

run-top_reset_counters: $(TOP_BIN)
	@set -e; for state_seed in $(RESET_SEEDS); do \
	  echo "reset_counters: initial state seed $$state_seed"; \
	  $(TOP_RUN) +verilator+seed+$$state_seed +test=reset_counters +seed=$$state_seed; \
	done

run-top_reset_ports: $(TOP_BIN)
	$(TOP_RUN) +test=reset_ports

# Releases and assertions with synchronizer chains resolving a cycle late,
# upsets of every chain stage in reset and just after it, and pairs of chain
# upsets that meet in one cycle outside reset and in reset
TOP_TESTS += top_reset_release_late top_reset_release_upset top_reset_release_pair

.PHONY: run-top_reset_release_late run-top_reset_release_upset run-top_reset_release_pair

run-top_reset_release_late run-top_reset_release_upset run-top_reset_release_pair: run-top_%: $(TOP_BIN)
	$(TOP_RUN) +test=$*
