# iw_halt_ctrl through its ports, at NUM_WP 1, 2 and 3 (the bench takes NUM_WP from the same flag).
HALT_CTRL_VSRC := rtl/iw_halt_ctrl.v verif/checkers/iw_halt_ctrl_chk.sv
HALT_CTRL_CSRC := tests/unit/halt_ctrl/tb_halt_ctrl.cpp tests/common/iw_model.cpp

TESTS += halt_ctrl halt_ctrl_wp1 halt_ctrl_wp3
halt_ctrl_TOP        := iw_halt_ctrl
halt_ctrl_VSRC       := $(HALT_CTRL_VSRC)
halt_ctrl_CSRC       := $(HALT_CTRL_CSRC)
halt_ctrl_VFLAGS     := -GNUM_WP=2 -CFLAGS -DIW_NUM_WP=2
halt_ctrl_wp1_TOP    := iw_halt_ctrl
halt_ctrl_wp1_VSRC   := $(HALT_CTRL_VSRC)
halt_ctrl_wp1_CSRC   := $(HALT_CTRL_CSRC)
halt_ctrl_wp1_VFLAGS := -GNUM_WP=1 -CFLAGS -DIW_NUM_WP=1
halt_ctrl_wp3_TOP    := iw_halt_ctrl
halt_ctrl_wp3_VSRC   := $(HALT_CTRL_VSRC)
halt_ctrl_wp3_CSRC   := $(HALT_CTRL_CSRC)
halt_ctrl_wp3_VFLAGS := -GNUM_WP=3 -CFLAGS -DIW_NUM_WP=3
