# The one-port RAM wrapper alone against a one-port RAM model: the default 2048 x 78
# shape, and a small narrow one.
TESTS += trace_ram
trace_ram_TOP    := it_ram_1p
trace_ram_VSRC   := rtl/it_ram_1p.v
trace_ram_CSRC   := tests/unit/trace_ram/tb_trace_ram.cpp
trace_ram_VFLAGS := -GDEPTH=2048 -GWIDTH=78 -GAW=11 -CFLAGS -DIT_RAM_DEPTH=2048 -CFLAGS -DIT_RAM_WIDTH=78

TESTS += trace_ram_small
trace_ram_small_TOP    := it_ram_1p
trace_ram_small_VSRC   := rtl/it_ram_1p.v
trace_ram_small_CSRC   := tests/unit/trace_ram/tb_trace_ram.cpp
trace_ram_small_VFLAGS := -GDEPTH=16 -GWIDTH=20 -GAW=4 -CFLAGS -DIT_RAM_DEPTH=16 -CFLAGS -DIT_RAM_WIDTH=20
