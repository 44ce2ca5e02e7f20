# imp_trace alone through its register port at the default parameters.
TESTS += trace_top
trace_top_TOP    := imp_trace
trace_top_VSRC   := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/imp_trace.f) \
                    $(shell sed -n 's/^\(verif\/.*\.sv\)$$/\1/p' verif/imp_trace_checkers.f)
trace_top_CSRC   := tests/top/trace_top/trace_top.cpp tests/common/it_model.cpp
trace_top_VFLAGS := -CFLAGS -DIT_DEPTH=2048 -CFLAGS -DIT_SEG_MAX=8 -CFLAGS -DIT_TS_W=8
$(BUILD)/tests/trace_top/Vtb: rtl/imp_trace_defs.vh
