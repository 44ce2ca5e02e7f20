# imp_trace's RAM arbiter alone: grant, write priority and the RAM input flops.
TESTS += trace_ram_arb
trace_ram_arb_TOP    := it_ram_arb
trace_ram_arb_VSRC   := rtl/it_ram_arb.v verif/checkers/it_ram_arb_chk.sv
trace_ram_arb_CSRC   := tests/unit/trace_ram_arb/tb_trace_ram_arb.cpp
trace_ram_arb_VFLAGS := -GAW=11 -GENTRY_W=78 -CFLAGS -DIT_AW=11 -CFLAGS -DIT_ENTRY_W=78
$(BUILD)/tests/trace_ram_arb/Vtb: rtl/imp_trace_defs.vh
