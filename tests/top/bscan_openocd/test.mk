# OpenOCD over remote_bitbang runs an EXTEST sequence on imp_bscan; pins against the model.
TESTS += bscan_openocd
bscan_openocd_TOP  := imp_bscan
bscan_openocd_VSRC  = $(IBV_RTL_FILES) $(IBV_CHK_FILES)
bscan_openocd_CSRC := tests/top/bscan_openocd/tb_bscan_openocd.cpp tests/common/ib_model.cpp
