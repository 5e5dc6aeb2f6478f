# Gate-level checks of the synthesized netlist, outside CI

# Netlist of make synth and the ASAP7 cell models of the flow
GATE_RESULTS   ?= $(SYN_RESULTS)
GATE_NETLIST    = $(GATE_RESULTS)/1_2_yosys.v
GATE_CELLS     ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_COMB       = $(addprefix $(GATE_CELLS)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
                  OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v)
GATE_MODELS     = $(GATE_COMB) $(GATE_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v

# The Verilator build takes its flops from dv/gate/aa_gate_flops.v, because the
# flow's flop models race there (see that file). A netlist with any other
# sequential cell stops that build with an unknown module.
GATE_VL_MODELS  = $(GATE_COMB) dv/gate/aa_gate_flops.v

# Every file of the Verilator build runs in the time unit of the testbench. The
# cell models set 1ns/10ps, which the netlist, the RTL and the bank backdoor
# after them would take, and the backdoor then rounds its waits for the middle
# of a cycle to whole nanoseconds or to nothing, so its forces miss the edges
# and the banks keep their reset values. The combinational models have no delays.
GATE_VL_TIME    = --timescale-override 1ps/1ps

GATE_JOBS      ?= 2
GATE_CROSSINGS ?= 300
GATE_COUNTERS  ?= 31
GATE_FIRST_COUNTER ?= 0
IVERILOG       ?= iverilog
VVP            ?= vvp

# Units run as gates. Empty keeps the defaults below, and a list of data-path units
# (such as exp or rx) runs those as gates and every other unit as RTL.
GATE_DATAPATH  := rx cal seed clus feat l1 l23 exp
GATE_UNIT      ?=

# Netlist source: synth takes the netlist of make synth, and unit takes the netlist
# of each unit of GATE_UNIT from its own synthesis in GATE_SYN_WORK (make gate-syn)
# and splices it into the RTL top level.
GATE_FROM      ?= synth
GATE_SYN_WORK  ?= $(CURDIR)/$(BUILD)/gate_syn
gate_unit_netlist = $(GATE_SYN_WORK)/aa_$(1)/results/asap7/aa_$(1)/base/1_2_yosys.v

# Weight sets of dv/tests/cases that gate-top loads into both banks through the
# backdoor of the RTL store, one run each. Empty runs once with the reset banks.
GATE_WEIGHTS   ?=

# Units kept as modules of their own in the netlist of make synth that run as RTL
# instead. The whole netlist needs far more than 8 GB in either simulator, so by
# default gate-top runs aa_ctl, aa_out, the reset synchronizers and the top-level
# logic as gates, and gate-reset adds aa_rx, the one data-path unit with control
# state. An empty list runs the whole netlist.
GATE_TOP_RTL   ?= $(if $(GATE_UNIT),$(filter-out $(GATE_UNIT),wts ctl out $(GATE_DATAPATH)),wts $(GATE_DATAPATH))
GATE_RESET_RTL ?= $(if $(GATE_UNIT),$(filter-out $(GATE_UNIT),wts ctl out $(GATE_DATAPATH)),wts $(filter-out rx,$(GATE_DATAPATH)))
gate-inputs-top gate-top-build: GATE_RTL = $(GATE_TOP_RTL)
gate-inputs-reset gate-reset: GATE_RTL = $(GATE_RESET_RTL)

# Own build folder for every choice of gate units
gate_empty     :=
gate_space     := $(gate_empty) $(gate_empty)
GATE_DIR        = $(CURDIR)/$(BUILD)/gate$(if $(GATE_UNIT),_$(GATE_FROM)_$(subst $(gate_space),_,$(strip $(GATE_UNIT))))
GATE_TIME       = /usr/bin/time -a -o $(GATE_DIR)/memory.txt -f "%M kB peak, %e s"

GATE_RTL_LIST   = $(shell awk 'function rd(f,  l){while((getline l < f)>0){if(l ~ /^-f /){rd(substr(l,4))}else{print l}}} BEGIN{rd("$(RTL_F)")}')
GATE_INCDIRS    = $(patsubst +incdir+%,%,$(filter +incdir+%,$(GATE_RTL_LIST)))
GATE_RTL_FILES  = $(filter %.v,$(GATE_RTL_LIST))
ifeq ($(GATE_FROM),unit)
GATE_DESIGN     = $(GATE_DIR)/design_$(1).v $(filter-out $(foreach unit,$(GATE_UNIT),rtl/$(unit)/%),$(GATE_RTL_FILES))
GATE_WTS_RTL    = $(if $(filter wts,$(GATE_UNIT)),,dut.u_wts)
else
GATE_DESIGN     = $(if $(GATE_RTL),$(GATE_DIR)/design_$(1).v $(filter-out rtl/aa_top.v,$(GATE_RTL_FILES)),$(GATE_NETLIST))
GATE_WTS_RTL    = $(if $(filter wts,$(GATE_RTL)),dut.u_wts.u_rtl)
endif

.PHONY: gate-syn gate-inputs-top gate-inputs-reset gate-top gate-top-build gate-top-run gate-reset

# Flow's synthesis step of each unit of GATE_UNIT alone at full size, with the
# layout config and no reduced-size defines
gate-syn:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "gate: FLOW_HOME does not hold the flow"; exit 1; }
	@test -n "$(GATE_UNIT)" || { echo "gate: name the units to synthesize in GATE_UNIT"; exit 1; }
	@set -e; for unit in $(GATE_UNIT); do \
	  mkdir -p $(GATE_SYN_WORK)/aa_$$unit; \
	  echo "gate: synthesizing aa_$$unit at full size, log in $(GATE_SYN_WORK)/aa_$$unit/synth.log"; \
	  MAKEFLAGS= /usr/bin/time -o $(GATE_SYN_WORK)/aa_$$unit/memory.txt -f "%M kB peak, %e s" \
	    $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	    WORK_HOME=$(GATE_SYN_WORK)/aa_$$unit NUM_CORES=1 PNR_UNIT=aa_$$unit VERILOG_DEFINES= PNR_SIZE=whole \
	    synth > $(GATE_SYN_WORK)/aa_$$unit/synth.log 2>&1 \
	    || { tail -n 20 $(GATE_SYN_WORK)/aa_$$unit/synth.log; exit 1; }; \
	  echo "gate: aa_$$unit synthesized, $$(cat $(GATE_SYN_WORK)/aa_$$unit/memory.txt)"; \
	done

# Fail plainly on a missing netlist or cell model, then write the design
gate-inputs-top gate-inputs-reset: gate-inputs-%:
	@for model in $(GATE_MODELS); do \
	  test -f $$model || { echo "gate: no cell model $$model"; exit 1; }; done
	@mkdir -p $(GATE_DIR)
ifeq ($(GATE_FROM),unit)
	@test -n "$(GATE_UNIT)" || { echo "gate: GATE_FROM=unit needs the units in GATE_UNIT"; exit 1; }
	@for unit in $(GATE_UNIT); do \
	  test -f $(call gate_unit_netlist,$$unit) || { echo "gate: no netlist $(call gate_unit_netlist,$$unit), run make gate-syn"; exit 1; }; done
	@echo "gate: $(addprefix aa_,$(GATE_UNIT)) as gates from their own synthesis, every other unit as RTL"
	python3 dv/gate/gate_units.py --top-rtl rtl/aa_top.v --out $(GATE_DIR)/design_$*.v \
	  $(foreach unit,$(GATE_UNIT),--unit-netlist aa_$(unit)=$(call gate_unit_netlist,$(unit)))
else
	@test "$(GATE_FROM)" = synth || { echo "gate: GATE_FROM is synth or unit, not $(GATE_FROM)"; exit 1; }
	@test -f "$(GATE_NETLIST)" || { echo "gate: no netlist $(GATE_NETLIST)"; exit 1; }
	@echo "gate: netlist $(GATE_NETLIST)"
	@echo "gate: units as RTL: $(if $(GATE_RTL),$(GATE_RTL),none)"
	$(if $(GATE_RTL),python3 dv/gate/gate_units.py --netlist $(GATE_NETLIST) --top-rtl rtl/aa_top.v \
	  --out $(GATE_DIR)/design_$*.v $(GATE_RTL))
endif

# Top-level random test of the netlist against the C model in Verilator, built
# once and run for every weight set
gate-top:
	$(MAKE) --no-print-directory gate-top-build
	$(MAKE) --no-print-directory gate-top-run

# The generated code is split as for the RTL top level, because one compile job of
# the whole root file of a netlist takes over 2 GB
gate-top-build: gate-inputs-top
	@test -z "$(GATE_WEIGHTS)" -o -n "$(GATE_WTS_RTL)" || { echo "gate: GATE_WEIGHTS needs aa_wts as RTL"; exit 1; }
	@echo "gate: building the top-level testbench, bank backdoor $(if $(GATE_WTS_RTL),at $(GATE_WTS_RTL),none)"
	$(GATE_TIME) $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  --x-assign unique --x-initial unique $(GATE_VL_TIME) -j $(GATE_JOBS) --build-jobs $(GATE_JOBS) -CFLAGS "-O1" $(TOP_SPLIT) \
	  +define+AA_TB_GATE $(if $(GATE_WTS_RTL),+define+AA_TB_WTS=$(GATE_WTS_RTL)) \
	  $(addprefix -I,$(GATE_INCDIRS)) -Idv/top -Idv/model -Idv/gate \
	  -CFLAGS "-I$(CURDIR)/dv/model" -LDFLAGS -lm \
	  $(GATE_VL_MODELS) $(call GATE_DESIGN,top) $(if $(GATE_WTS_RTL),dv/bind/aa_wts_backdoor.sv) \
	  dv/top/aa_tb_inject_pkg.sv dv/top/aa_tb.sv $(TOP_C) $(TOP_CPP) \
	  --top-module aa_tb -Mdir $(GATE_DIR)/top -o $(GATE_DIR)/Vaa_tb > $(GATE_DIR)/top_build.log 2>&1 \
	  || { tail -n 30 $(GATE_DIR)/top_build.log; exit 1; }
	@echo "gate: top-level testbench built, $$(tail -n 1 $(GATE_DIR)/memory.txt)"

gate-top-run:
	@test -x $(GATE_DIR)/Vaa_tb || { echo "gate: no testbench $(GATE_DIR)/Vaa_tb, run make gate-top-build"; exit 1; }
	@failed=0; for weights in $(if $(GATE_WEIGHTS),$(GATE_WEIGHTS),reset); do \
	  log=$(GATE_DIR)/top_$$weights.log; \
	  echo "gate: running gate_random over $(GATE_CROSSINGS) crossings with the $$weights banks, log in $$log"; \
	  set -o pipefail; $(GATE_TIME) $(GATE_DIR)/Vaa_tb $(VSIM_RUN) +test=gate_random +crossings=$(GATE_CROSSINGS) \
	    $$(test $$weights = reset || echo +weights=$$weights) 2>&1 | tee $$log; \
	  if grep -q "^PASS gate_random" $$log; then echo "gate: $$weights passed, $$(tail -n 1 $(GATE_DIR)/memory.txt)"; \
	  else echo "gate: $$weights FAILED"; failed=1; fi; \
	done; exit $$failed

# Reset from unknown state in Icarus, with the register reads of the bench
gate-reset: gate-inputs-reset
	@echo "gate: compiling the reset bench for Icarus"
	$(GATE_TIME) $(IVERILOG) -s aa_gate_reset_tb -o $(GATE_DIR)/reset.vvp $(addprefix -I,$(GATE_INCDIRS)) \
	  $(GATE_MODELS) $(call GATE_DESIGN,reset) dv/gate/aa_gate_reset_tb.v > $(GATE_DIR)/reset_build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(GATE_DIR)/reset_build.log | tail -n 30; exit 1; }
	@echo "gate: running the reset bench, log in $(GATE_DIR)/reset.log"
	set -o pipefail; $(GATE_TIME) stdbuf -oL $(VVP) -n $(GATE_DIR)/reset.vvp +counters=$(GATE_COUNTERS) \
	  +first_counter=$(GATE_FIRST_COUNTER) 2>&1 | tee $(GATE_DIR)/reset.log
	@echo "gate: reset bench finished, $$(tail -n 1 $(GATE_DIR)/memory.txt)"
	@grep -q "PASS gate_reset" $(GATE_DIR)/reset.log
