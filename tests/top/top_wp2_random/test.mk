# Random release 2.0 watchpoint configurations through the pins, at NUM_WP 2, 1 and 3.
TOP_WP2_RANDOM_VSRC := $(RTL_FILES) $(CHK_FILES) tests/top/harness/tb_top.sv
TOP_WP2_RANDOM_CSRC := tests/top/top_wp2_random/top_wp2_random.cpp tests/common/iw_model.cpp

TESTS += top_wp2_random top_wp2_random_wp1 top_wp2_random_wp3
top_wp2_random_TOP        := tb_top
top_wp2_random_VSRC       := $(TOP_WP2_RANDOM_VSRC)
top_wp2_random_CSRC       := $(TOP_WP2_RANDOM_CSRC)
top_wp2_random_VFLAGS     := -GNUM_WP=2
top_wp2_random_wp1_TOP    := tb_top
top_wp2_random_wp1_VSRC   := $(TOP_WP2_RANDOM_VSRC)
top_wp2_random_wp1_CSRC   := $(TOP_WP2_RANDOM_CSRC)
top_wp2_random_wp1_VFLAGS := -GNUM_WP=1
top_wp2_random_wp3_TOP    := tb_top
top_wp2_random_wp3_VSRC   := $(TOP_WP2_RANDOM_VSRC)
top_wp2_random_wp3_CSRC   := $(TOP_WP2_RANDOM_CSRC)
top_wp2_random_wp3_VFLAGS := -GNUM_WP=3
$(BUILD)/tests/top_wp2_random/Vtb: tests/top/harness/iw_top_harness.h
$(BUILD)/tests/top_wp2_random_wp1/Vtb: tests/top/harness/iw_top_harness.h
$(BUILD)/tests/top_wp2_random_wp3/Vtb: tests/top/harness/iw_top_harness.h
