# Hardware reset tests

# Each run starts from random initial state with a seed of its own, which
# follows the common run options and replaces their seed
RESET_SEEDS ?= 3 11

TOP_TESTS += top_reset_counters top_reset_ports

.PHONY: run-top_reset_counters run-top_reset_ports

run-top_reset_counters: $(TOP_BIN)
	@set -e; for state_seed in $(RESET_SEEDS); do \
	  echo "reset_counters: initial state seed $$state_seed"; \
	  $(TOP_RUN) +verilator+seed+$$state_seed +test=reset_counters +seed=$$state_seed; \
	done

run-top_reset_ports: $(TOP_BIN)
	$(TOP_RUN) +test=reset_ports
