# Line, branch and cover-point coverage over the test list of make test

COVERAGE       ?= 0
COVERAGE_DIR   := $(BUILD)/coverage
COVERAGE_FLAGS := --coverage-line --coverage-user -Idv/bind dv/coverage/coverage.vlt dv/coverage/aa_cover.sv
COVERAGE_MIN   := 90
COVERAGE_HITS  := 10

# The model self-test and the zlib check of the model's CRC compile no RTL, and the
# protection cell's property bench is built without coverage, so none of them leaves
# data. The list is expanded late, because fragments read after this one still add to
# UNIT_TESTS.
COVERAGE_SKIP  := model crc tmr_prop
COVERAGE_UNITS = $(filter-out $(COVERAGE_SKIP),$(UNIT_TESTS))

# Instrument every bench and give each run its own data file
# The file name is taken from TEST_NAME in the shell, which run_tests.sh sets for every
# test, because a make variable holding $@ would be expanded too early in TOP_RUN.
ifeq ($(COVERAGE),1)
$(shell mkdir -p $(COVERAGE_DIR)/data)
VSIM_FLAGS += $(COVERAGE_FLAGS)
VSIM_RUN   += +verilator+coverage+file+$(abspath $(COVERAGE_DIR))/data/$${TEST_NAME:-manual}.dat
TOP_RUN    += +verilator+coverage+file+$(abspath $(COVERAGE_DIR))/data/$${TEST_NAME:-manual}.dat
endif

# Rebuild the top-level bench when coverage is switched on or off
# A first plain build gets an old mark, so that an existing plain binary is kept.
COVERAGE_MODE := $(BUILD)/coverage_mode_$(COVERAGE)

$(COVERAGE_MODE):
	@mkdir -p $(BUILD)
	@if [ "$(COVERAGE)" = 0 ] && ! ls $(BUILD)/coverage_mode_* >/dev/null 2>&1; then \
	  touch -d @0 $@; \
	else \
	  rm -f $(BUILD)/coverage_mode_*; \
	  touch $@; \
	fi

$(TOP_BIN): $(COVERAGE_MODE)

.PHONY: coverage coverage-run coverage-report coverage-clean

# Judge the data of the last instrumented run, or run the list first when there is none
coverage:
	@start=$$(date +%s); \
	if ls $(COVERAGE_DIR)/data/*.dat >/dev/null 2>&1; then \
	  echo "coverage: judging the data of the last instrumented run in $(COVERAGE_DIR)/data"; \
	  tests=0; \
	else \
	  echo "coverage: no data in $(COVERAGE_DIR)/data, running the test list with COVERAGE=1"; \
	  $(MAKE) --no-print-directory coverage-run; \
	  tests=$$?; \
	fi; \
	$(MAKE) --no-print-directory coverage-report; \
	report=$$?; \
	echo "coverage: took $$(( $$(date +%s) - start )) s"; \
	[ $$tests = 0 ] && [ $$report = 0 ]

# The test list of make test with every bench instrumented
coverage-run:
	@mkdir -p $(COVERAGE_DIR)/data
	$(MAKE) --no-print-directory test COVERAGE=1

# Judge the data without running anything
coverage-report:
	python3 dv/coverage/coverage_report.py --data $(COVERAGE_DIR)/data \
	  --tests "$(COVERAGE_UNITS) $(TOP_TESTS)" --known dv/known_failing.txt \
	  --exclusions dv/coverage/exclusions.txt --plan doc/verification.rst --min $(COVERAGE_MIN) \
	  --min-hits $(COVERAGE_HITS) \
	  --sources "rtl dv/coverage/aa_cover.sv dv/coverage/coverage.vlt" \
	  --summary $(COVERAGE_DIR)/summary.txt --annotate $(COVERAGE_DIR)/annotate

# Drop the data, so the next make coverage runs the list again
coverage-clean:
	rm -rf $(COVERAGE_DIR)/data
