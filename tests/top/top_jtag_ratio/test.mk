TESTS += top_jtag_ratio
top_jtag_ratio_TOP  := tb_top
top_jtag_ratio_VSRC := $(RTL_FILES) $(CHK_FILES) tests/top/harness/tb_top.sv
top_jtag_ratio_CSRC := tests/top/top_jtag_ratio/top_jtag_ratio.cpp tests/common/iw_model.cpp
$(BUILD)/tests/top_jtag_ratio/Vtb: tests/top/harness/iw_top_harness.h
