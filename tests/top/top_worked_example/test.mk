TESTS += top_worked_example
top_worked_example_TOP  := tb_top
top_worked_example_VSRC := $(RTL_FILES) $(CHK_FILES) tests/top/harness/tb_top.sv
top_worked_example_CSRC := tests/top/top_worked_example/top_worked_example.cpp tests/common/iw_model.cpp
$(BUILD)/tests/top_worked_example/Vtb: tests/top/harness/iw_top_harness.h
