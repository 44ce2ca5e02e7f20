# imp_trace's readout unit alone against the model's readout, with the table, the capture
# writes and the RAM emulated around it: the default shape and a small one.
TESTS += trace_readout
trace_readout_TOP    := it_readout
trace_readout_VSRC   := rtl/it_readout.v verif/checkers/it_readout_chk.sv
trace_readout_CSRC   := tests/unit/trace_readout/tb_trace_readout.cpp tests/common/it_model.cpp
trace_readout_VFLAGS := -GSEG_MAX=8 -GTS_W=8 -GAW=11 -GENTRY_W=78 \
                        -CFLAGS -DIT_SEG_MAX=8 -CFLAGS -DIT_TS_W=8 -CFLAGS -DIT_AW=11
$(BUILD)/tests/trace_readout/Vtb: rtl/imp_trace_defs.vh

TESTS += trace_readout_small
trace_readout_small_TOP    := it_readout
trace_readout_small_VSRC   := rtl/it_readout.v verif/checkers/it_readout_chk.sv
trace_readout_small_CSRC   := tests/unit/trace_readout/tb_trace_readout.cpp tests/common/it_model.cpp
trace_readout_small_VFLAGS := -GSEG_MAX=4 -GTS_W=3 -GAW=6 -GENTRY_W=73 \
                              -CFLAGS -DIT_SEG_MAX=4 -CFLAGS -DIT_TS_W=3 -CFLAGS -DIT_AW=6
$(BUILD)/tests/trace_readout_small/Vtb: rtl/imp_trace_defs.vh
