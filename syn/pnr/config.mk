# ASAP7 placement and routing of one unit
PNR_UNIT ?= aa_out

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

# Read the shared blocks and the sources of the unit only, because the front end checks every
# module it reads, and a reduced size is legal only for the unit it is meant for
AA_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
AA_LIST    := $(shell cd $(AA_ROOT) && awk 'function rd(f,  l){while((getline l < f)>0){if(l ~ /^-f /){rd(substr(l,4))}else{print l}}} BEGIN{rd("rtl/aa_top.f")}')
AA_FILES   := $(filter rtl/common/% rtl/$(patsubst aa_%,%,$(PNR_UNIT))/%,$(filter %.v,$(AA_LIST)))
AA_INCDIRS := $(patsubst +incdir+%,%,$(filter +incdir+%,$(AA_LIST)))

export VERILOG_FILES        = $(addprefix $(AA_ROOT)/,$(AA_FILES))
export VERILOG_INCLUDE_DIRS = $(addprefix $(AA_ROOT)/,$(AA_INCDIRS))
export SDC_FILE             = $(AA_ROOT)/syn/pnr/constraint.sdc

# Reduced sizes of the units past 40,000 cells, given as defines of the shared headers
PNR_SIZE_aa_cal  = AA_NUM_CELLS=16 AA_NUM_LINKS=4 AA_CODES_W=112 AA_ES_W=288
PNR_SIZE_aa_l1   = AA_L1_N=4 AA_L1W_W=768 AA_L1_ACTS_W=40
PNR_SIZE_aa_l23  = AA_L2_N=2 AA_L2W_W=512 AA_L2_ACTS_W=20 AA_HEAD_IN=2 AA_HW_W=64
PNR_SIZE_aa_seed = AA_NUM_CELLS=24 AA_NUM_LINKS=6 AA_ES_W=432 AA_NBR_W=576 AA_SEED_BCAST=2
PNR_SIZE_aa_clus = AA_NUM_CELLS=8 AA_NUM_LINKS=2 AA_ES_W=144 AA_NBR_W=64 AA_RINGS_W=16
PNR_SIZE_aa_feat = AA_NUM_CELLS=24 AA_ES_W=432 AA_RINGS_W=48 AA_FEAT_CLUSTERS=1 AA_FEAT_KEPT=65
PNR_SIZE_aa_wts  = AA_WTS_CAL_CELLS=1 AA_WTS_NBR_ROWS=1 AA_WTS_FEAT_N=1 AA_WTS_L1_N=1 AA_WTS_L1_IN=2 \
                   AA_WTS_L2_N=1 AA_WTS_L2_IN=1 AA_WTS_HEAD_N=1 AA_WTS_HEAD_POS=1 \
                   AA_WTS_HEAD_IN=1
export PNR_SIZE        = $(if $(PNR_SIZE_$(PNR_UNIT)),$(PNR_SIZE_$(PNR_UNIT)),whole)
export VERILOG_DEFINES = $(addprefix -D ,$(PNR_SIZE_$(PNR_UNIT)))

# Front end and mapping as for the full design
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
export ABC_AREA           = 1

# Set the hierarchy options here, because the top Makefile also reads syn/config.mk and exports
# the keep list of the full design, which names modules that a unit does not have
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 20000
export SYNTH_KEEP_MODULES      =

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# Slow corner for setup, fast corner for hold, both timed at the end
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Write the corner slacks and the routing state after the final extraction
export POST_FINAL_REPORT_TCL = $(AA_ROOT)/syn/pnr/final.tcl
export PNR_RESULT           ?= $(WORK_HOME)/$(PNR_UNIT)_pnr.txt
