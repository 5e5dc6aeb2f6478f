# Top-level testbench: one build, one run per test

TOP_DIR      := build/top
TOP_BIN      := $(TOP_DIR)/Vaa_tb
TOP_SCAN     := $(TOP_DIR)/scan
TOP_NAMES    := empty showers shower_empty link_errors full_occupancy max_exponent equal_seeds \
                link_delay bc0_header misalign mask_tp bank_i2c swaps resets strobe lost_bc0 \
                counters random accuracy campaign upset_flops relock_bank glitch_pack glitch_enable \
                glitch_valid cover_upset_write
TOP_TESTS    += $(addprefix top_,$(TOP_NAMES))
TOP_SV       := dv/top/aa_tb_inject_pkg.sv $(sort $(wildcard dv/bind/*.sv)) dv/top/aa_tb.sv
TOP_C        := $(sort $(wildcard dv/model/*.c))
TOP_CPP      := dv/top/aa_tb_upset.cpp
TOP_RTL      := $(wildcard rtl/*.v rtl/*/*.v rtl/*/*.vh rtl/*.f rtl/*/*.f)
TOP_DEPS     := $(TOP_SV) $(TOP_C) $(TOP_CPP) dv/top/aa_tb.vlt $(TOP_SCAN)/upset.vlt $(wildcard dv/top/*.svh) \
                $(wildcard dv/model/*.h dv/model/*.svh) $(TOP_RTL)
TOP_RUN      := $(TOP_BIN) $(VSIM_RUN)
TOP_JOBS     ?= $(JOBS)

# Split the generated code into files and functions of a few thousand statements, so that
# every compile job has work and no single function makes gcc slow. The files are not
# grouped again, which keeps them the same for any job count and lets ccache reuse the
# objects whose code did not change.
TOP_SPLIT    := --output-split 10000 --output-split-cfuncs 2000 --output-groups 0

# Campaign split: seeds 1 to CAMPAIGN_SEEDS, each its own run of CAMPAIGN_CROSSINGS
CAMPAIGN_SEEDS     ?= 8
CAMPAIGN_CROSSINGS ?= 25000
CAMPAIGN_PARALLEL  ?= 2

.PHONY: top-build upset-scan campaign $(addprefix run-top_,$(TOP_NAMES))

top-build: $(TOP_BIN)

# Control flops of the design for the upset injector, the Verilator configuration
# that makes them public and the testbench writes that flip them
$(TOP_SCAN)/upset.vlt: $(TOP_RTL) dv/top/aa_tb_data_regs.txt dv/scripts/upset_scan.py
	@mkdir -p $(TOP_SCAN)
	python3 dv/scripts/upset_scan.py --yosys $(YOSYS) --out $(TOP_SCAN)

# The scan alone, failing when a unit has no control flop
upset-scan: $(TOP_SCAN)/upset.vlt
	python3 dv/scripts/upset_scan.py --reuse --check --out $(TOP_SCAN)

$(TOP_BIN): $(TOP_DEPS)
	@mkdir -p $(TOP_DIR)
	@if [ -z "$(TOP_C)" ]; then echo "top: no C model sources in dv/model"; exit 1; fi
	$(VERILATOR) $(VSIM_FLAGS) -j $(TOP_JOBS) --build-jobs $(TOP_JOBS) $(TOP_SPLIT) \
	  -Idv/top -Idv/model -Idv/bind -I$(TOP_SCAN) \
	  -CFLAGS "-I$(CURDIR)/dv/model" -LDFLAGS -lm \
	  rtl/lint/waivers.vlt dv/top/aa_tb.vlt $(TOP_SCAN)/upset.vlt -f $(RTL_F) $(TOP_SV) $(TOP_C) $(TOP_CPP) \
	  --top-module aa_tb -Mdir $(TOP_DIR)/obj -o $(CURDIR)/$(TOP_BIN)

$(addprefix run-top_,$(TOP_NAMES)): run-top_%: $(TOP_BIN)
	$(TOP_RUN) +test=$* $(if $(filter campaign,$*),+aa_glitch)

# All 200,000 crossings of the upset and glitch campaign, outside CI
campaign: $(TOP_BIN)
	dv/scripts/campaign.sh $(CAMPAIGN_SEEDS) $(CAMPAIGN_CROSSINGS) $(CAMPAIGN_PARALLEL) $(TOP_RUN)

# A phase copy upset and an output enable glitch on another copy at the same
# edge, in every crossing of a short campaign
TOP_TESTS += top_campaign_vote
.PHONY: run-top_campaign_vote
run-top_campaign_vote: $(TOP_BIN)
	$(TOP_RUN) +test=campaign +aa_glitch +crossings=40 \
	  +upset_path=u_ctl.u_phase.u_phase_copy0.value_reg +upset_bit=0 +upset_cycle=13 \
	  +glitch_kind=6 +glitch_copy=1 +glitch_cycle=13
