TESTS += top_mailbox
top_mailbox_TOP  := tb_top
top_mailbox_VSRC := $(RTL_FILES) $(CHK_FILES) tests/top/harness/tb_top.sv
top_mailbox_CSRC := tests/top/top_mailbox/top_mailbox.cpp tests/common/iw_model.cpp
$(BUILD)/tests/top_mailbox/Vtb: tests/top/harness/iw_top_harness.h
