# OpenOCD over remote_bitbang runs EXTEST and debug-chain scans through imp-watch's TAP
# with imp_bscan_chain on its external port; pins and captures against the models.
TESTS += watch_bscan_openocd
watch_bscan_openocd_TOP  := tb_watch_bscan
watch_bscan_openocd_VSRC  = $(IBV_WATCH_VSRC)
watch_bscan_openocd_CSRC := tests/top/watch_bscan_openocd/tb_watch_bscan_openocd.cpp \
                            tests/common/ib_model.cpp tests/common/iw_model.cpp
