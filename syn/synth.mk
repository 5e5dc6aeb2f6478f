# Synthesis and slow-corner timing of the full design on ASAP7, outside CI

SYN_WORK    ?= $(CURDIR)/$(BUILD)/synth
SYN_CORES   ?= 4
SYN_PATHS   ?= 30
SYN_ORFS     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES)
SYN_RESULTS  = $(SYN_WORK)/results/asap7/aa_top/base
SYN_REPORTS  = $(SYN_WORK)/reports/asap7/aa_top/base

SYN_COUNT    = python3 syn/synth_report.py --stat $(SYN_REPORTS)/synth_stat.txt \
               --rtlil $(SYN_RESULTS)/1_1_yosys_canonicalize.rtlil --netlist $(SYN_RESULTS)/1_2_yosys.v \
               --copies $(SYN_REPORTS)/aa_copies.txt --units $(SYN_REPORTS)/aa_units.txt

.PHONY: synth synth-count synth-report

synth:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not hold the flow"; exit 1; }
	@echo "synth: running the flow's synthesis step in $(SYN_WORK)"
	$(SYN_ORFS) synth
	$(MAKE) --no-print-directory synth-count SYN_WORK=$(SYN_WORK)
	$(MAKE) --no-print-directory synth-report SYN_WORK=$(SYN_WORK)

# Count cells per unit and the register copies before timing, so that a lost copy fails early
synth-count:
	@test -f $(SYN_REPORTS)/synth_stat.txt || { echo "synth: no cell statistics in $(SYN_REPORTS)"; exit 1; }
	@echo "synth: cells per unit and copy count of the synthesis results"
	$(SYN_COUNT) --synthesis-only

# Time the netlist and check it, also on the results of an earlier run
synth-report:
	@test -f $(SYN_RESULTS)/1_2_yosys.v || { echo "synth: no netlist in $(SYN_RESULTS)"; exit 1; }
	@test -f $(SYN_RESULTS)/1_synth.odb || { echo "synth: no database in $(SYN_RESULTS)"; exit 1; }
	@echo "synth: buffering and timing the netlist at the slow corner"
	SYN_LIBS="$$($(SYN_ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	SYN_DONT_USE="$$($(SYN_ORFS) print-DONT_USE_CELLS | sed -n 's/^DONT_USE_CELLS: //p')" \
	SYN_ODB=$(SYN_RESULTS)/1_synth.odb SYN_SDC=$(CURDIR)/syn/constraint.sdc SYN_PATHS=$(SYN_PATHS) \
	SYN_RESULT=$(SYN_REPORTS)/aa_timing.txt SYN_PATH_REPORT=$(SYN_REPORTS)/aa_paths.txt \
	SYN_LIMIT_REPORT=$(SYN_REPORTS)/aa_limits.txt \
	  openroad -no_splash -exit syn/sta.tcl > $(SYN_REPORTS)/aa_sta.log 2>&1 || { tail -20 $(SYN_REPORTS)/aa_sta.log; exit 1; }
	@echo "synth: summary and copy count"
	$(SYN_COUNT) --timing $(SYN_REPORTS)/aa_timing.txt --sta-log $(SYN_REPORTS)/aa_sta.log \
	  --limits $(SYN_REPORTS)/aa_limits.txt | tee $(SYN_REPORTS)/aa_summary.txt; exit $${PIPESTATUS[0]}
