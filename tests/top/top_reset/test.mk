TESTS += top_reset
top_reset_TOP  := tb_top
top_reset_VSRC := $(RTL_FILES) $(CHK_FILES) tests/top/harness/tb_top.sv
top_reset_CSRC := tests/top/top_reset/top_reset.cpp tests/common/iw_model.cpp
$(BUILD)/tests/top_reset/Vtb: tests/top/harness/iw_top_harness.h
