# imp-watch (EXT_BSCAN = 1) with imp_bscan_chain on its external boundary-scan port;
# top_watch_nobscan: the same wrapper with EXT_BSCAN = 0. The chain's checkers are
# bound; the standalone TAP's checker is left out (no ib_tap_regs in this wrapper).
IBV_RTL_FILES ?= $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/imp_bscan.f 2>/dev/null)
IBV_CHK_FILES ?= $(shell sed -n 's/^\(verif\/.*\.sv\)$$/\1/p' verif/imp_bscan_checkers.f 2>/dev/null)
IBV_WATCH_VSRC = $(sort $(RTL_FILES) $(IBV_RTL_FILES)) $(CHK_FILES) \
                 $(filter-out %ib_tap_regs_chk.sv,$(IBV_CHK_FILES)) \
                 tests/top/top_watch_bscan/tb_watch_bscan.sv
TESTS += top_watch_bscan
top_watch_bscan_TOP  := tb_watch_bscan
top_watch_bscan_VSRC  = $(IBV_WATCH_VSRC)
top_watch_bscan_CSRC := tests/top/top_watch_bscan/top_watch_bscan.cpp tests/common/ib_model.cpp \
                        tests/common/iw_model.cpp
