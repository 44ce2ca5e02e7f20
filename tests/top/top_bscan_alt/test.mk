# imp_bscan standalone in the second configuration (ib::Config::alternate()); the
# -G values are those of tests/unit/bscan_chain/test.mk and another IDCODE_VALUE.
TESTS += top_bscan_alt
top_bscan_alt_TOP    := imp_bscan
top_bscan_alt_VSRC    = $(IBV_RTL_FILES) $(IBV_CHK_FILES)
top_bscan_alt_CSRC   := tests/top/top_bscan/top_bscan.cpp tests/common/ib_model.cpp
top_bscan_alt_VFLAGS  = $(IBV_ALT_GFLAGS) -GIDCODE_VALUE="32'h5E3D2C1B" -CFLAGS -DIB_CONFIG_ALT
