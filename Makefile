# Aachen-MLP build, lint, elaboration and tests

SHELL     := /bin/bash
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= $(shell nproc)
BUILD     ?= build

RTL_F     := rtl/aa_top.f
BUILDS    := default no_exp no_shape
DEFINE_default  :=
DEFINE_no_exp   := AA_NO_EXP
DEFINE_no_shape := AA_NO_SHAPE

# Simulation options shared by every bench
VSIM_FLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
              -O2 -j $(JOBS) --build-jobs $(JOBS) -CFLAGS "-O2" -Irtl/common
VSIM_RUN   := +verilator+rand+reset+2 +verilator+seed+7

# Test lists, extended by the bench fragments
UNIT_TESTS :=
TOP_TESTS  :=
-include $(sort $(wildcard dv/unit/*/bench.mk))
-include $(sort $(wildcard dv/top/*.mk))
-include $(sort $(wildcard syn/*.mk dv/formal/*.mk dv/coverage/*.mk dv/gate/*.mk))

.PHONY: all ci lint elab test unit top clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# Everything CI runs, lint, elaboration and proofs side by side, then the tests
# with coverage on, the judgement of their coverage data and the mutant table
ci:
	$(MAKE) -j 6 lint elab formal
	TEST_PARALLEL=6 JOBS=4 $(MAKE) test COVERAGE=1
	$(MAKE) coverage
	MUTANT_PARALLEL=4 MUTANT_JOBS=2 $(MAKE) mutants

# Verilator -Wall and slang on every shipped build
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: $* build"
	$(VERILATOR) --lint-only -Wall $(if $(DEFINE_$*),+define+$(DEFINE_$*)) \
	  rtl/lint/waivers.vlt -f $(RTL_F) --top-module aa_top
	$(SLANG) --std 1364-2005 -q $(if $(DEFINE_$*),-D $(DEFINE_$*)) -f $(RTL_F) --top aa_top
	@echo "lint: $* build clean"

# Yosys elaboration, failing on latches, loops and bad drivers
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab: $* build"
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang --std 1364-2005 \
	  $(if $(DEFINE_$*),-D $(DEFINE_$*)) -f $(RTL_F) --top aa_top; \
	  script syn/elab.ys"
	@echo "elab: $* build clean"

# Self-checking unit and top-level tests
# The top-level build and the unit benches first, then the top-level runs
test:
	dv/scripts/run_tests.sh $(if $(TOP_TESTS),top_build) $(UNIT_TESTS) $(if $(TOP_TESTS),-- $(TOP_TESTS))

run-top_build: $(if $(TOP_TESTS),top-build)

unit:
	dv/scripts/run_tests.sh $(UNIT_TESTS)

top:
	dv/scripts/run_tests.sh $(TOP_TESTS)

clean:
	rm -rf $(BUILD)
