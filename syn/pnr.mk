# Placement and routing of every unit on ASAP7, outside CI

PNR_UNITS  := aa_rx aa_cal aa_seed aa_clus aa_feat aa_l1 aa_l23 aa_exp aa_wts aa_out aa_ctl
PNR_UNIT   ?=
PNR_LIST    = $(if $(PNR_UNIT),$(PNR_UNIT),$(PNR_UNITS))
PNR_WORK   ?= $(CURDIR)/$(BUILD)/pnr
PNR_CORES  ?= 2
PNR_GB     ?= 8

# Run as many units at once as the cores and the free memory allow, at least one
PNR_JOBS   ?= $(shell awk -v cores=$$(nproc) -v per=$(PNR_CORES) -v gb=$(PNR_GB) \
                '/MemAvailable/ {n = int($$2 / 1048576 / gb); c = int(cores / per); \
                 if (c < n) n = c; if (n < 1) n = 1; print n}' /proc/meminfo)
PNR_ORFS    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
              WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS))

pnr:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not hold the flow"; exit 1; }
	@echo "pnr: laying out $(PNR_LIST), $(PNR_JOBS) at a time with $(PNR_CORES) cores each"
	-$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-,$(PNR_LIST))
	$(MAKE) --no-print-directory pnr-report

# Record the commit of the sources, then run the flow to its final report. The flow's
# steps write side products that later rules name, so its make runs serially and stops
# at the first error whatever the flags of this one.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@mkdir -p $(PNR_WORK)
	@echo "$$(git rev-parse --short HEAD)$$(git status --porcelain -- rtl syn | grep -q . && echo -modified)" \
	  > $(PNR_WORK)/$*_commit.txt
	@echo "pnr: $* started from $$(cat $(PNR_WORK)/$*_commit.txt), log in $(PNR_WORK)/$*_flow.log"
	@MAKEFLAGS= $(PNR_ORFS) PNR_UNIT=$* $(PNR_WORK)/logs/asap7/$*/base/6_report.log > $(PNR_WORK)/$*_flow.log 2>&1 \
	  && echo "pnr: $* finished" || { echo "pnr: $* flow failed, see $(PNR_WORK)/$*_flow.log"; exit 1; }

# Judge the finished units, also on the results of an earlier run
pnr-report:
	python3 syn/pnr/pnr_report.py --work $(PNR_WORK) $(PNR_LIST)
