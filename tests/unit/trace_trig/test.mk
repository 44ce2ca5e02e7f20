# imp_trace's trigger sources and bus sample stage alone against the model's sample stage.
TESTS += trace_trig
trace_trig_TOP  := tb_trace_trig
trace_trig_VSRC := rtl/iw_sync.v rtl/it_trig.v rtl/it_bus_sample.v tests/unit/trace_trig/tb_trace_trig.sv
trace_trig_CSRC := tests/unit/trace_trig/tb_trace_trig.cpp tests/common/it_model.cpp
$(BUILD)/tests/trace_trig/Vtb: rtl/imp_trace_defs.vh
