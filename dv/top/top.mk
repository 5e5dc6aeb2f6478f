# Top-level testbench: one build, one run per test

TOP_DIR      := build/top
TOP_BIN      := $(TOP_DIR)/Vaa_tb
TOP_NAMES    := empty showers shower_empty link_errors full_occupancy max_exponent equal_seeds \
                link_delay bc0_header misalign mask_tp bank_i2c swaps resets strobe lost_bc0 \
                counters random accuracy campaign glitch_pack glitch_enable glitch_valid
TOP_TESTS    += $(addprefix top_,$(TOP_NAMES))
TOP_SV       := dv/top/aa_tb_inject_pkg.sv $(sort $(wildcard dv/bind/*.sv)) dv/top/aa_tb.sv
TOP_C        := $(sort $(wildcard dv/model/*.c))
TOP_CPP      := dv/top/aa_tb_upset.cpp
TOP_DEPS     := $(TOP_SV) $(TOP_C) $(TOP_CPP) dv/top/aa_tb.vlt $(wildcard dv/top/*.svh) $(wildcard dv/model/*.h dv/model/*.svh) \
                $(wildcard rtl/*.v rtl/*/*.v rtl/*/*.vh rtl/*.f rtl/*/*.f)
TOP_RUN      := $(TOP_BIN) $(VSIM_RUN)

.PHONY: top-build campaign $(addprefix run-top_,$(TOP_NAMES))

top-build: $(TOP_BIN)

$(TOP_BIN): $(TOP_DEPS)
	@mkdir -p $(TOP_DIR)
	@if [ -z "$(TOP_C)" ]; then echo "top: no C model sources in dv/model"; exit 1; fi
	$(VERILATOR) $(VSIM_FLAGS) -Idv/top -Idv/model -CFLAGS "-I$(CURDIR)/dv/model" -LDFLAGS -lm \
	  rtl/lint/waivers.vlt dv/top/aa_tb.vlt -f $(RTL_F) $(TOP_SV) $(TOP_C) $(TOP_CPP) --top-module aa_tb \
	  -Mdir $(TOP_DIR)/obj -o $(CURDIR)/$(TOP_BIN)

$(addprefix run-top_,$(TOP_NAMES)): run-top_%: $(TOP_BIN)
	$(TOP_RUN) +test=$* $(if $(filter campaign,$*),+aa_glitch)

# All 200,000 crossings of the upset and glitch campaign, outside CI
campaign: $(TOP_BIN)
	$(TOP_RUN) +test=campaign +aa_glitch +crossings=200000
