TESTS += top_stop_on_write
top_stop_on_write_TOP  := tb_top
top_stop_on_write_VSRC := $(RTL_FILES) $(CHK_FILES) tests/top/harness/tb_top.sv
top_stop_on_write_CSRC := tests/top/top_stop_on_write/top_stop_on_write.cpp tests/common/iw_model.cpp
$(BUILD)/tests/top_stop_on_write/Vtb: tests/top/harness/iw_top_harness.h
