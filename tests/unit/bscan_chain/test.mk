# imp_bscan_chain alone, driven at its external-port side from a TAP state walk, in the
# default configuration and (bscan_chain_alt) in the specification's second one.
IBV_RTL_FILES ?= $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/imp_bscan.f 2>/dev/null)
IBV_CHK_FILES ?= $(shell sed -n 's/^\(verif\/.*\.sv\)$$/\1/p' verif/imp_bscan_checkers.f 2>/dev/null)
# The second configuration, as ib::Config::alternate() has it.
IBV_ALT_GFLAGS := -GNUM_IN=3 -GNUM_OUT=5 -GNUM_OUT_EN=2 -GNUM_BIDIR=1 \
                  -GOUT_EN_MAP="40'h0001010001" -GCHAIN_ORDER="96'h0602040901050B070008030A" \
                  -GSAFE_VALUE="12'b101001101101"

TESTS += bscan_chain
bscan_chain_TOP  := imp_bscan_chain
bscan_chain_VSRC  = $(IBV_RTL_FILES) $(IBV_CHK_FILES)
bscan_chain_CSRC := tests/unit/bscan_chain/tb_bscan_chain.cpp tests/common/ib_model.cpp

TESTS += bscan_chain_alt
bscan_chain_alt_TOP    := imp_bscan_chain
bscan_chain_alt_VSRC    = $(IBV_RTL_FILES) $(IBV_CHK_FILES)
bscan_chain_alt_CSRC   := tests/unit/bscan_chain/tb_bscan_chain.cpp tests/common/ib_model.cpp
bscan_chain_alt_VFLAGS := $(IBV_ALT_GFLAGS) -CFLAGS -DIB_CONFIG_ALT
