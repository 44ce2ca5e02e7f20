TESTS += top_bad_input
top_bad_input_TOP  := tb_top
top_bad_input_VSRC := $(RTL_FILES) $(CHK_FILES) tests/top/harness/tb_top.sv
top_bad_input_CSRC := tests/top/top_bad_input/top_bad_input.cpp tests/common/iw_model.cpp
$(BUILD)/tests/top_bad_input/Vtb: tests/top/harness/iw_top_harness.h
