TESTS += top_openocd
top_openocd_TOP  := imp_watch
top_openocd_VSRC := $(RTL_FILES) $(CHK_FILES)
top_openocd_CSRC := tests/top/openocd/tb_openocd.cpp tests/common/iw_model.cpp
