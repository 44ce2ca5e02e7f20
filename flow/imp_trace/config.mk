# imp_trace in the stock OpenROAD flow, platform asap7, timed at the slow corner (WC)
# with the fast corner (BC) as the second analysis corner; the RAM is two
# fakeram7_2048x39 macros, selected in the RAM wrapper by IT_RAM_FAKERAM7.
IT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM        = asap7
export DESIGN_NAME     = imp_trace
export DESIGN_NICKNAME = imp_trace

# The design's own file list is the one source of the RTL files.
IT_RTL_FILES := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(IT_ROOT)/rtl/imp_trace.f)
export VERILOG_FILES        = $(addprefix $(IT_ROOT)/,$(IT_RTL_FILES))
export VERILOG_INCLUDE_DIRS = $(IT_ROOT)/rtl
export VERILOG_DEFINES      = -D IT_RAM_FAKERAM7
export SDC_FILE             = $(IT_ROOT)/constraints/imp_trace.sdc
# The constraints name their period through a Tcl variable, which the flow's own scan of
# the SDC for a period cannot read; this is the clock's period.
export ABC_CLOCK_PERIOD_IN_PS = 2000

export SYNTH_HDL_FRONTEND = slang
# Without -noabc, and with the platform's adder map, adders become slow ripple chains.
export SYNTH_ARGS     = -noabc
export ADDER_MAP_FILE =

# The RAM macros: one-port, no write mask, 2048 x 39 each.
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# The macros' Liberty view has one corner, so at their input pins the fast corner (BC)
# keeps less hold slack than the slow one (WC): a first routed run ended with +0.3 ps at
# WC and -20.3 ps at BC on the macros' data inputs. Hold is repaired with a margin that
# covers that difference.
export HOLD_SLACK_MARGIN = 60
# The register port's access decodes arrive late (1200 ps input delay, the host's 60% on
# chip) and their minimum delay is a flop's clock-to-output, so their paths need hold
# buffers and have little setup slack left: a routed run with no setup margin ended at
# -31.8 ps (WC) from reg_write_i, behind about 600 ps of hold buffers. Repairs keep a
# setup margin, so that hold buffers never take a path's last setup slack.
export SETUP_SLACK_MARGIN = 80

# Each macro is 20.33 x 166.6 um; the core holds both side by side with their halos and
# leaves the standard cells most of the rest, with room for clock tree, repair buffers
# and routing.
export DIE_AREA  = 0 0 110 190
export CORE_AREA = 5 5 105 185

# Flow outputs stay in the project's build tree unless WORK_HOME says otherwise.
export WORK_HOME ?= $(IT_ROOT)/build/orfs-imp_trace
