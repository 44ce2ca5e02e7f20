# imp_bscan standalone over the JTAG driver against the reference model, default
# configuration; top_bscan_alt runs the same tests in the second configuration.
IBV_RTL_FILES ?= $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/imp_bscan.f 2>/dev/null)
IBV_CHK_FILES ?= $(shell sed -n 's/^\(verif\/.*\.sv\)$$/\1/p' verif/imp_bscan_checkers.f 2>/dev/null)
TESTS += top_bscan
top_bscan_TOP  := imp_bscan
top_bscan_VSRC  = $(IBV_RTL_FILES) $(IBV_CHK_FILES)
top_bscan_CSRC := tests/top/top_bscan/top_bscan.cpp tests/common/ib_model.cpp
