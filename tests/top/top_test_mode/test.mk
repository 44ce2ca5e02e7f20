TESTS += top_test_mode
top_test_mode_TOP  := tb_top
top_test_mode_VSRC := $(RTL_FILES) $(CHK_FILES) tests/top/harness/tb_top.sv
top_test_mode_CSRC := tests/top/top_test_mode/top_test_mode.cpp tests/common/iw_model.cpp
$(BUILD)/tests/top_test_mode/Vtb: tests/top/harness/iw_top_harness.h
