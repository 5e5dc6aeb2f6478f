# ASAP7 synthesis of the full default build
export PLATFORM        = asap7
export DESIGN_NAME     = aa_top
export DESIGN_NICKNAME = aa_top

# Take the sources and include folders from the file lists
AA_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
AA_LIST    := $(shell cd $(AA_ROOT) && awk 'function rd(f,  l){while((getline l < f)>0){if(l ~ /^-f /){rd(substr(l,4))}else{print l}}} BEGIN{rd("rtl/aa_top.f")}')
AA_FILES   := $(filter %.v,$(AA_LIST))
AA_INCDIRS := $(patsubst +incdir+%,%,$(filter +incdir+%,$(AA_LIST)))

export VERILOG_FILES        = $(addprefix $(AA_ROOT)/,$(AA_FILES))
export VERILOG_INCLUDE_DIRS = $(addprefix $(AA_ROOT)/,$(AA_INCDIRS))
export SDC_FILE             = $(AA_ROOT)/syn/constraint.sdc

# Front end and mapping
# Map with the area script of ABC, because the speed script ran for over ten minutes on the layer-one
# array alone and then failed with status F.
export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export ADDER_MAP_FILE          =
export ABC_AREA                = 1

# Keep units above the size limit as their own modules, which bounds run time and memory
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 20000

# Keep every unit as a module too, because the size limit alone dissolves the smaller units into
# aa_top and the cell statistics then give no size for them
AA_UNITS := rx cal seed clus feat l1 l23 exp wts out ctl
export SYNTH_KEEP_MODULES = $(foreach unit,$(AA_UNITS),aa_$(unit)$$aa_top.u_$(unit))

# Slow corner for timing, fast corner for hold
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*
