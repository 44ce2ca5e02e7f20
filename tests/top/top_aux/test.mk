# The auxiliary register port through the pins: NUM_WP 2 with EXT_BSCAN 1, and NUM_WP 1.
TOP_AUX_VSRC := $(RTL_FILES) $(CHK_FILES) tests/top/harness/tb_top.sv
TOP_AUX_CSRC := tests/top/top_aux/top_aux.cpp tests/common/iw_model.cpp

TESTS += top_aux top_aux_wp1
top_aux_TOP        := tb_top
top_aux_VSRC       := $(TOP_AUX_VSRC)
top_aux_CSRC       := $(TOP_AUX_CSRC)
top_aux_VFLAGS     := -GNUM_WP=2 -GEXT_BSCAN=1
top_aux_wp1_TOP    := tb_top
top_aux_wp1_VSRC   := $(TOP_AUX_VSRC)
top_aux_wp1_CSRC   := $(TOP_AUX_CSRC)
top_aux_wp1_VFLAGS := -GNUM_WP=1 -GEXT_BSCAN=0
$(BUILD)/tests/top_aux/Vtb: tests/top/harness/iw_top_harness.h
$(BUILD)/tests/top_aux_wp1/Vtb: tests/top/harness/iw_top_harness.h
