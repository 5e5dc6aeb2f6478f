# Placement and routing of one unit on ASAP7, outside CI

PNR_UNIT   ?= aa_out
PNR_WORK   ?= $(CURDIR)/$(BUILD)/pnr
PNR_CORES  ?= 2
PNR_ORFS    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
              WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) PNR_UNIT=$(PNR_UNIT)
PNR_LOGS    = $(PNR_WORK)/logs/asap7/$(PNR_UNIT)/base
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(PNR_UNIT)/base

.PHONY: pnr pnr-report

pnr:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not hold the flow"; exit 1; }
	@echo "pnr: running the flow on $(PNR_UNIT) in $(PNR_WORK)"
	$(PNR_ORFS) $(PNR_LOGS)/6_report.log
	$(MAKE) --no-print-directory pnr-report PNR_UNIT=$(PNR_UNIT) PNR_WORK=$(PNR_WORK)

# Judge the finished unit, also on the results of an earlier run
pnr-report:
	python3 syn/pnr/pnr_report.py --unit $(PNR_UNIT) --result $(PNR_WORK)/$(PNR_UNIT)_pnr.txt \
	  --route-log $(PNR_LOGS)/5_2_route.log --drc $(PNR_REPORTS)/5_route_drc.rpt \
	  | tee $(PNR_WORK)/$(PNR_UNIT)_summary.txt; exit $${PIPESTATUS[0]}
