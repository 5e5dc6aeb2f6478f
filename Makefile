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
# The one-time setup code (constructors, initial values, the registration of every
# coverage point) builds without optimization, because gcc spends minutes on it at -O2
# for the top level while it runs once.
VSIM_OPT   := -MAKEFLAGS "OPT_FAST=-O2" -MAKEFLAGS "OPT_SLOW=-O0" -MAKEFLAGS "OPT_GLOBAL=-O2"
VSIM_FLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
              -O2 -j $(JOBS) --build-jobs $(JOBS) $(VSIM_OPT) -Irtl/common
VSIM_RUN   := +verilator+rand+reset+2 +verilator+seed+7

# Layout size defines of a unit, read from the layout config so that the benches of the
# reduced builds follow it
PNR_CONFIG := syn/pnr/config.mk
pnr_size    = $(shell awk -v name=PNR_SIZE_$(1) '$$1 == name && $$2 == "=" { \
                line = $$0; \
                while (line ~ /\\$$/ && (getline more) > 0) line = substr(line, 1, length(line) - 1) " " more; \
                sub(/^[^=]*=[ \t]*/, "", line); print line }' $(PNR_CONFIG))

# Test lists, extended by the bench fragments
UNIT_TESTS :=
TOP_TESTS  :=
-include $(sort $(wildcard dv/unit/*/bench.mk))
# The top-level build fragment first, because the others name its binary as a prerequisite
-include dv/top/top.mk
-include $(filter-out dv/top/top.mk,$(sort $(wildcard dv/top/*.mk)))
-include $(sort $(wildcard syn/*.mk dv/formal/*.mk dv/coverage/*.mk dv/gate/*.mk))

# Unit benches spend their time in the C++ build rather than in the run, so they compile
# at -O1 and one object per generated file. The mutant rows build them the same way and
# reuse the unchanged objects through ccache.
UNIT_BUILD_FLAGS := --output-groups 0 -CFLAGS -O1
$(addprefix run-,$(UNIT_TESTS)): VSIM_FLAGS += $(UNIT_BUILD_FLAGS)

.PHONY: all ci lint elab test list-unit-tests unit top clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# Everything CI runs: the tests with coverage on, beside lint, elaboration, the proofs
# and the mutant table, then the judgement of the coverage data, sized from the cores
ci:
	dv/scripts/ci.sh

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

# Size define checks at elaboration, run by hand and not in CI: every layout size of the
# layout config must elaborate, and every broken combination must stop on its own check
PNR_SIZE_UNITS = $(shell awk '$$1 ~ /^PNR_SIZE_aa_/ && $$2 == "=" { sub(/^PNR_SIZE_/, "", $$1); print $$1 }' $(PNR_CONFIG))

.PHONY: size-checks
size-checks:
	@test -n "$(PNR_SIZE_UNITS)" || { echo "size-checks: no PNR_SIZE_ lines in $(PNR_CONFIG), FAIL"; exit 1; }
	VERILATOR=$(VERILATOR) SLANG=$(SLANG) YOSYS=$(YOSYS) BUILD=$(BUILD) dv/scripts/size_checks.sh \
	  $(foreach unit,$(PNR_SIZE_UNITS),"$(unit):$(call pnr_size,$(unit))")

# Self-checking unit and top-level tests
# The top-level build and the unit benches first, then the top-level runs, the longest
# ones first so that none of them starts last. The order follows the run times of make
# test COVERAGE=1 on eight cores, longest first down to about a minute. A position test
# stands next to the release test it resembles until its own time is known.
TOP_FIRST = top_crc_masks top_phase_copy_pairs top_accuracy top_pos_accuracy top_reset_counters top_crc_spoil \
            top_bank_i2c top_pos_random top_crc_modes top_crc_slip top_reset_release_pair top_bank_map_i2c \
            top_pos_swap top_pos_padded top_crc_double top_crc_snapshot top_reset_ports top_crc_upset \
            top_reset_release_upset top_counters top_pos_counter top_pos_edges top_crc_reset \
            top_reset_release_late top_cover_control top_relock_bank top_upset_flops top_swap_window_relock \
            top_crc_load_pm127 top_cover_upset_write top_crc_load_random top_random top_pos_pm127 \
            top_pos_carry top_pos_zero top_glitch_valid top_mask_tp top_misalign top_swaps top_campaign
TOP_ORDER = $(foreach test,$(TOP_FIRST),$(filter $(test),$(TOP_TESTS))) $(filter-out $(TOP_FIRST),$(TOP_TESTS))

test:
	dv/scripts/run_tests.sh $(if $(TOP_TESTS),top_build) $(UNIT_TESTS) $(if $(TOP_TESTS),-- $(TOP_ORDER))

list-unit-tests:
	@echo $(UNIT_TESTS)

run-top_build: $(if $(TOP_TESTS),top-build)

unit:
	dv/scripts/run_tests.sh $(UNIT_TESTS)

top:
	dv/scripts/run_tests.sh $(TOP_TESTS)

clean:
	rm -rf $(BUILD)
