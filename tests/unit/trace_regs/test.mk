# imp_trace's capture and readout logic, register traffic on every clock, against the
# reference model, in five parameter sets. The lists come from the block's file lists
# (mk/imp_trace.mk is read after the test folders).
IT_TB_VSRC := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/imp_trace.f) \
              $(shell sed -n 's/^\(verif\/.*\.sv\)$$/\1/p' verif/imp_trace_checkers.f)

TESTS += trace_regs
trace_regs_TOP    := imp_trace
trace_regs_VSRC   := $(IT_TB_VSRC)
trace_regs_CSRC   := tests/unit/trace_regs/tb_trace_regs.cpp tests/common/it_model.cpp
trace_regs_VFLAGS := -GDEPTH=64 -GSEG_MAX=4 -GTS_W=3 \
                     -CFLAGS -DIT_DEPTH=64 -CFLAGS -DIT_SEG_MAX=4 -CFLAGS -DIT_TS_W=3
$(BUILD)/tests/trace_regs/Vtb: rtl/imp_trace_defs.vh

TESTS += trace_regs_min
trace_regs_min_TOP    := imp_trace
trace_regs_min_VSRC   := $(IT_TB_VSRC)
trace_regs_min_CSRC   := tests/unit/trace_regs/tb_trace_regs.cpp tests/common/it_model.cpp
trace_regs_min_VFLAGS := -GDEPTH=16 -GSEG_MAX=8 -GTS_W=1 \
                         -CFLAGS -DIT_DEPTH=16 -CFLAGS -DIT_SEG_MAX=8 -CFLAGS -DIT_TS_W=1
$(BUILD)/tests/trace_regs_min/Vtb: rtl/imp_trace_defs.vh

TESTS += trace_regs_def
trace_regs_def_TOP    := imp_trace
trace_regs_def_VSRC   := $(IT_TB_VSRC)
trace_regs_def_CSRC   := tests/unit/trace_regs/tb_trace_regs.cpp tests/common/it_model.cpp
trace_regs_def_VFLAGS := -CFLAGS -DIT_DEPTH=2048 -CFLAGS -DIT_SEG_MAX=8 -CFLAGS -DIT_TS_W=8
$(BUILD)/tests/trace_regs_def/Vtb: rtl/imp_trace_defs.vh

TESTS += trace_regs_seg1
trace_regs_seg1_TOP    := imp_trace
trace_regs_seg1_VSRC   := $(IT_TB_VSRC)
trace_regs_seg1_CSRC   := tests/unit/trace_regs/tb_trace_regs.cpp tests/common/it_model.cpp
trace_regs_seg1_VFLAGS := -GSEG_MAX=1 \
                          -CFLAGS -DIT_DEPTH=2048 -CFLAGS -DIT_SEG_MAX=1 -CFLAGS -DIT_TS_W=8
$(BUILD)/tests/trace_regs_seg1/Vtb: rtl/imp_trace_defs.vh

TESTS += trace_regs_seg16
trace_regs_seg16_TOP    := imp_trace
trace_regs_seg16_VSRC   := $(IT_TB_VSRC)
trace_regs_seg16_CSRC   := tests/unit/trace_regs/tb_trace_regs.cpp tests/common/it_model.cpp
trace_regs_seg16_VFLAGS := -GDEPTH=4096 -GSEG_MAX=16 -GTS_W=16 \
                           -CFLAGS -DIT_DEPTH=4096 -CFLAGS -DIT_SEG_MAX=16 -CFLAGS -DIT_TS_W=16
$(BUILD)/tests/trace_regs_seg16/Vtb: rtl/imp_trace_defs.vh
