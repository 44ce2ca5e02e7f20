# imp_bscan at the edges of its parameter ranges, through tb_bscan_cfg: the smallest
# configuration (one pin of each kind, L = 5) and a wide one (64 inputs, 64 outputs on
# 3 enable cells, 40 bidirectional pins, L = 211). The same values go to the wrapper
# (-G) and to the bench's ib::Config::formula() (-D).
IBV_CFG_MIN  := NUM_IN=1 NUM_OUT=1 NUM_OUT_EN=1 NUM_BIDIR=1 ORDER_MUL=2 ORDER_ADD=1
IBV_CFG_WIDE := NUM_IN=64 NUM_OUT=64 NUM_OUT_EN=3 NUM_BIDIR=40 ORDER_MUL=7 ORDER_ADD=3
ibv_cfg_flags = $(foreach v,$(1),-G$(v) -CFLAGS -DIB_CFG_$(v))

TESTS += top_bscan_min
top_bscan_min_TOP    := tb_bscan_cfg
top_bscan_min_VSRC    = $(IBV_RTL_FILES) $(IBV_CHK_FILES) tests/top/top_bscan_cfg/tb_bscan_cfg.sv
top_bscan_min_CSRC   := tests/top/top_bscan/top_bscan.cpp tests/common/ib_model.cpp
top_bscan_min_VFLAGS  = $(call ibv_cfg_flags,$(IBV_CFG_MIN)) -CFLAGS -DIB_CFG_NAME=\\\"top_bscan_min\\\"

TESTS += top_bscan_wide
top_bscan_wide_TOP    := tb_bscan_cfg
top_bscan_wide_VSRC    = $(IBV_RTL_FILES) $(IBV_CHK_FILES) tests/top/top_bscan_cfg/tb_bscan_cfg.sv
top_bscan_wide_CSRC   := tests/top/top_bscan/top_bscan.cpp tests/common/ib_model.cpp
top_bscan_wide_VFLAGS  = $(call ibv_cfg_flags,$(IBV_CFG_WIDE)) -CFLAGS -DIB_CFG_NAME=\\\"top_bscan_wide\\\"
