# The BSDL file of the default configuration against imp_bscan at its pins.
TESTS += bscan_bsdl
bscan_bsdl_TOP  := imp_bscan
bscan_bsdl_VSRC  = $(IBV_RTL_FILES) $(IBV_CHK_FILES)
bscan_bsdl_CSRC := tests/top/bscan_bsdl/bscan_bsdl.cpp tests/common/ib_model.cpp
