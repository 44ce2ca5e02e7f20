TESTS += top_spi_reconfig
top_spi_reconfig_TOP  := tb_top
top_spi_reconfig_VSRC := $(RTL_FILES) $(CHK_FILES) tests/top/harness/tb_top.sv
top_spi_reconfig_CSRC := tests/top/top_spi_reconfig/top_spi_reconfig.cpp tests/common/iw_model.cpp
$(BUILD)/tests/top_spi_reconfig/Vtb: tests/top/harness/iw_top_harness.h
