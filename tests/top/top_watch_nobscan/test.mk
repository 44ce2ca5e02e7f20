# imp-watch with EXT_BSCAN = 0: the four boundary-scan opcodes act as BYPASS and the
# external port's outputs stay 0 (wrapper and bench of top_watch_bscan).
TESTS += top_watch_nobscan
top_watch_nobscan_TOP    := tb_watch_bscan
top_watch_nobscan_VSRC    = $(IBV_WATCH_VSRC)
top_watch_nobscan_CSRC   := tests/top/top_watch_bscan/top_watch_bscan.cpp tests/common/ib_model.cpp \
                            tests/common/iw_model.cpp
top_watch_nobscan_VFLAGS := -GEXT_BSCAN=0 -CFLAGS -DIB_NO_EXT
