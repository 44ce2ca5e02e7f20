TESTS += top_dbgrq
top_dbgrq_TOP  := tb_top
top_dbgrq_VSRC := $(RTL_FILES) $(CHK_FILES) tests/top/harness/tb_top.sv
top_dbgrq_CSRC := tests/top/top_dbgrq/top_dbgrq.cpp tests/common/iw_model.cpp
$(BUILD)/tests/top_dbgrq/Vtb: tests/top/harness/iw_top_harness.h
