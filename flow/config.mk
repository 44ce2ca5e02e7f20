# imp-watch in the stock OpenROAD flow, platform asap7, timed at the slow corner (WC)
# with the fast corner (BC) as the second analysis corner.
IW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM        = asap7
export DESIGN_NAME     = imp_watch
export DESIGN_NICKNAME = imp_watch

# The design's own file list is the one source of the RTL files.
IW_RTL_FILES := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(IW_ROOT)/rtl/imp_watch.f)
export VERILOG_FILES        = $(addprefix $(IW_ROOT)/,$(IW_RTL_FILES))
export VERILOG_INCLUDE_DIRS = $(IW_ROOT)/rtl
export VERILOG_TOP_PARAMS   = NUM_WP 2
export SDC_FILE             = $(IW_ROOT)/constraints/imp_watch.sdc
# The constraints name their periods through Tcl variables, which the flow's own scan of
# the SDC for a period cannot read; this is the system clock's period.
export ABC_CLOCK_PERIOD_IN_PS = 2000

export SYNTH_HDL_FRONTEND = slang
# Without -noabc, and with the platform's adder map, adders become slow ripple chains.
export SYNTH_ARGS     = -noabc
export ADDER_MAP_FILE =

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The floorplan needs a core size; 40% leaves room for clock tree, repair buffers and routing.
export CORE_UTILIZATION = 40

# Flow outputs stay in the project's build tree unless WORK_HOME says otherwise.
export WORK_HOME ?= $(IW_ROOT)/build/orfs
