# Line, branch and cover-point coverage over the test list of make test

COVERAGE_DIR   := $(BUILD)/coverage
COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt dv/coverage/aa_cover.sv
COVERAGE_MIN   := 90

# The model self-test compiles no RTL, so it is left out
COVERAGE_SKIP  := model
COVERAGE_UNITS := $(filter-out $(COVERAGE_SKIP),$(UNIT_TESTS))
COVERAGE_TESTS := $(COVERAGE_UNITS) $(if $(TOP_TESTS),top_build -- $(TOP_TESTS))

.PHONY: coverage coverage-run coverage-report

# Rebuild every bench in build/coverage with coverage on, run the list, then judge the data.
# Each run writes its own data file named after its make target.
coverage:
	@start=$$(date +%s); \
	echo "coverage: running $(words $(COVERAGE_UNITS) $(TOP_TESTS)) tests with coverage builds in $(COVERAGE_DIR)"; \
	rm -rf $(COVERAGE_DIR)/data; \
	mkdir -p $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs; \
	$(MAKE) --no-print-directory coverage-run BUILD=$(COVERAGE_DIR) TOP_DIR=$(COVERAGE_DIR)/top \
	  'VSIM_FLAGS=$(VSIM_FLAGS) $(COVERAGE_FLAGS)' \
	  'VSIM_RUN=$(VSIM_RUN) +verilator+coverage+file+$(CURDIR)/$(COVERAGE_DIR)/data/$$@.dat' \
	  'TOP_RUN=$$(TOP_BIN) $$(VSIM_RUN)'; \
	tests=$$?; \
	$(MAKE) --no-print-directory coverage-report; \
	report=$$?; \
	echo "coverage: took $$(( $$(date +%s) - start )) s"; \
	[ $$tests = 0 ] && [ $$report = 0 ]

coverage-run:
	TEST_LOG_DIR=$(BUILD)/logs dv/scripts/run_tests.sh $(COVERAGE_TESTS)

# Judge the data of the last run without running anything
coverage-report:
	python3 dv/coverage/coverage_report.py --data $(COVERAGE_DIR)/data \
	  --tests "$(COVERAGE_UNITS) $(TOP_TESTS)" --known dv/known_failing.txt \
	  --exclusions dv/coverage/exclusions.txt --plan doc/verification.rst --min $(COVERAGE_MIN) \
	  --summary $(COVERAGE_DIR)/summary.txt --annotate $(COVERAGE_DIR)/annotate
