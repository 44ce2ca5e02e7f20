# imp_bscan in the stock OpenROAD flow, platform asap7, timed at the slow corner (WC)
# with the fast corner (BC) as the second analysis corner; default configuration.
IB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM        = asap7
export DESIGN_NAME     = imp_bscan
export DESIGN_NICKNAME = imp_bscan

# The block's own file list is the one source of the RTL files.
IB_RTL_FILES := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(IB_ROOT)/rtl/imp_bscan.f)
export VERILOG_FILES        = $(addprefix $(IB_ROOT)/,$(IB_RTL_FILES))
export VERILOG_INCLUDE_DIRS = $(IB_ROOT)/rtl
export SDC_FILE             = $(IB_ROOT)/constraints/imp_bscan.sdc
# The constraints name their period through a Tcl variable, which the flow's own scan of
# the SDC for a period cannot read; this is TCK's period.
export ABC_CLOCK_PERIOD_IN_PS = 20000

export SYNTH_HDL_FRONTEND = slang
# As imp-watch's flow settings: no abc pre-pass and no adder map.
export SYNTH_ARGS     = -noabc
export ADDER_MAP_FILE =

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# A few hundred cells and 39 pins: the die is sized for the pins along its edges rather
# than by utilization, which would give a core too small to place them.
export DIE_AREA  = 0 0 30 30
export CORE_AREA = 2 2 28 28

# Flow outputs stay in the project's build tree unless WORK_HOME says otherwise.
export WORK_HOME ?= $(IB_ROOT)/build/orfs-imp_bscan
