TESTS += top_sigrok
top_sigrok_TOP  := tb_top
top_sigrok_VSRC := $(RTL_FILES) $(CHK_FILES) tests/top/harness/tb_top.sv
top_sigrok_CSRC := tests/top/top_sigrok/top_sigrok.cpp tests/common/iw_model.cpp
$(BUILD)/tests/top_sigrok/Vtb: tests/top/harness/iw_top_harness.h
