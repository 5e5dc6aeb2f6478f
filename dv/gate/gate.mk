# Gate-level checks of the synthesized netlist, outside CI

# Netlist of make synth and the ASAP7 cell models of the flow
GATE_RESULTS   ?= $(SYN_RESULTS)
GATE_NETLIST    = $(GATE_RESULTS)/1_2_yosys.v
GATE_CELLS     ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS     = $(addprefix $(GATE_CELLS)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
                  OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)
GATE_DIR        = $(CURDIR)/$(BUILD)/gate
GATE_JOBS      ?= 2
GATE_CROSSINGS ?= 300
GATE_COUNTERS  ?= 30
GATE_FIRST_COUNTER ?= 0
IVERILOG       ?= iverilog
VVP            ?= vvp

# Units kept as modules of their own in the netlist that run as RTL instead.
# The whole netlist needs far more than 8 GB in either simulator, so by default
# aa_ctl, aa_out, the reset synchronizers and the top-level logic run as gates.
# An empty list runs the whole netlist.
GATE_RTL       ?= wts rx cal seed clus feat l1 l23 exp

GATE_RTL_LIST   = $(shell awk 'function rd(f,  l){while((getline l < f)>0){if(l ~ /^-f /){rd(substr(l,4))}else{print l}}} BEGIN{rd("$(RTL_F)")}')
GATE_INCDIRS    = $(patsubst +incdir+%,%,$(filter +incdir+%,$(GATE_RTL_LIST)))
GATE_DESIGN     = $(if $(GATE_RTL),$(GATE_DIR)/design.v $(filter-out rtl/aa_top.v,$(filter %.v,$(GATE_RTL_LIST))),$(GATE_NETLIST))

.PHONY: gate-inputs gate-top gate-reset

# Fail plainly on a missing netlist or cell model
gate-inputs:
	@test -f "$(GATE_NETLIST)" || { echo "gate: no netlist $(GATE_NETLIST)"; exit 1; }
	@for model in $(GATE_MODELS); do \
	  test -f $$model || { echo "gate: no cell model $$model"; exit 1; }; done
	@mkdir -p $(GATE_DIR)
	@echo "gate: netlist $(GATE_NETLIST)"
	@echo "gate: units as RTL: $(if $(GATE_RTL),$(GATE_RTL),none)"
	$(if $(GATE_RTL),python3 dv/gate/gate_units.py --netlist $(GATE_NETLIST) --top-rtl rtl/aa_top.v \
	  --out $(GATE_DIR)/design.v $(GATE_RTL))

# Top-level random test of the netlist against the C model in Verilator
gate-top: gate-inputs
	@echo "gate: building the top-level testbench on the netlist"
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  --x-assign unique --x-initial unique -j $(GATE_JOBS) --build-jobs $(GATE_JOBS) -CFLAGS "-O1" \
	  +define+AA_TB_GATE $(addprefix -I,$(GATE_INCDIRS)) -Idv/top -Idv/model -Idv/gate \
	  -CFLAGS "-I$(CURDIR)/dv/model" -LDFLAGS -lm \
	  $(GATE_MODELS) $(GATE_DESIGN) dv/top/aa_tb_inject_pkg.sv dv/top/aa_tb.sv $(TOP_C) $(TOP_CPP) \
	  --top-module aa_tb -Mdir $(GATE_DIR)/top -o $(GATE_DIR)/Vaa_tb > $(GATE_DIR)/top_build.log 2>&1 \
	  || { tail -n 30 $(GATE_DIR)/top_build.log; exit 1; }
	@echo "gate: running gate_random over $(GATE_CROSSINGS) crossings, log in $(GATE_DIR)/top.log"
	set -o pipefail; $(GATE_DIR)/Vaa_tb $(VSIM_RUN) +test=gate_random +crossings=$(GATE_CROSSINGS) 2>&1 \
	  | tee $(GATE_DIR)/top.log
	@grep -q "^PASS gate_random" $(GATE_DIR)/top.log

# Reset from unknown state in Icarus, with the register reads of the bench
gate-reset: gate-inputs
	@echo "gate: compiling the reset bench for Icarus"
	$(IVERILOG) -s aa_gate_reset_tb -o $(GATE_DIR)/reset.vvp $(addprefix -I,$(GATE_INCDIRS)) \
	  $(GATE_MODELS) $(GATE_DESIGN) dv/gate/aa_gate_reset_tb.v > $(GATE_DIR)/reset_build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(GATE_DIR)/reset_build.log | tail -n 30; exit 1; }
	@echo "gate: running the reset bench, log in $(GATE_DIR)/reset.log"
	set -o pipefail; stdbuf -oL $(VVP) -n $(GATE_DIR)/reset.vvp +counters=$(GATE_COUNTERS) \
	  +first_counter=$(GATE_FIRST_COUNTER) 2>&1 | tee $(GATE_DIR)/reset.log
	@grep -q "PASS gate_reset" $(GATE_DIR)/reset.log
