# imp_watch (NUM_WP 2) with imp_trace (defaults) on its auxiliary port, through the pins;
# imp_trace's bound checkers run too. The harness drives the top as class Vtb_top.
TOP_TRACE_SYS_IT_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/imp_trace.f)
TOP_TRACE_SYS_IT_CHK := $(shell sed -n 's/^\(verif\/.*\.sv\)$$/\1/p' verif/imp_trace_checkers.f)

TESTS += top_trace_sys
top_trace_sys_TOP    := tb_trace_sys
top_trace_sys_VSRC   := $(sort $(RTL_FILES) $(TOP_TRACE_SYS_IT_RTL)) $(CHK_FILES) $(TOP_TRACE_SYS_IT_CHK) \
                        tests/top/top_trace_sys/tb_trace_sys.sv
top_trace_sys_CSRC   := tests/top/top_trace_sys/top_trace_sys.cpp tests/common/iw_model.cpp \
                        tests/common/it_model.cpp
top_trace_sys_VFLAGS := --prefix Vtb_top -GNUM_WP=2 -GEXT_BSCAN=0
$(BUILD)/tests/top_trace_sys/Vtb: tests/top/harness/iw_top_harness.h rtl/imp_trace_defs.vh
