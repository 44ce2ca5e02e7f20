# Directed release 2.0 watchpoint tests through the pins, at NUM_WP 3 and 2.
TOP_WP2_DIRECTED_VSRC := $(RTL_FILES) $(CHK_FILES) tests/top/harness/tb_top.sv
TOP_WP2_DIRECTED_CSRC := tests/top/top_wp2_directed/top_wp2_directed.cpp tests/common/iw_model.cpp

TESTS += top_wp2_directed top_wp2_directed_wp2
top_wp2_directed_TOP        := tb_top
top_wp2_directed_VSRC       := $(TOP_WP2_DIRECTED_VSRC)
top_wp2_directed_CSRC       := $(TOP_WP2_DIRECTED_CSRC)
top_wp2_directed_VFLAGS     := -GNUM_WP=3
top_wp2_directed_wp2_TOP    := tb_top
top_wp2_directed_wp2_VSRC   := $(TOP_WP2_DIRECTED_VSRC)
top_wp2_directed_wp2_CSRC   := $(TOP_WP2_DIRECTED_CSRC)
top_wp2_directed_wp2_VFLAGS := -GNUM_WP=2
$(BUILD)/tests/top_wp2_directed/Vtb: tests/top/harness/iw_top_harness.h
$(BUILD)/tests/top_wp2_directed_wp2/Vtb: tests/top/harness/iw_top_harness.h
