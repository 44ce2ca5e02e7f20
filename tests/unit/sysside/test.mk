# The system-domain core with the JTAG and SPI sides driven directly, for each legal
# NUM_WP, and one build with narrow bus fields.
SYSSIDE_VSRC := tests/unit/sysside/tb_sysside.sv rtl/iw_host_arb.v rtl/iw_dbg_regs.v \
                rtl/iw_bus_sample.v rtl/iw_wp_unit.v rtl/iw_halt_ctrl.v rtl/iw_mailbox.v \
                verif/checkers/iw_host_arb_chk.sv verif/checkers/iw_dbg_regs_chk.sv \
                verif/checkers/iw_wp_unit_chk.sv verif/checkers/iw_halt_ctrl_chk.sv \
                verif/checkers/iw_mailbox_chk.sv verif/checkers/iw_bus_sample_chk.sv
SYSSIDE_CSRC := tests/unit/sysside/tb_sysside.cpp tests/common/iw_model.cpp

TESTS += sysside sysside_wp1 sysside_wp3 sysside_narrow
sysside_TOP           := tb_sysside
sysside_VSRC          := $(SYSSIDE_VSRC)
sysside_CSRC          := $(SYSSIDE_CSRC)
sysside_VFLAGS        := -GNUM_WP=2
sysside_wp1_TOP       := tb_sysside
sysside_wp1_VSRC      := $(SYSSIDE_VSRC)
sysside_wp1_CSRC      := $(SYSSIDE_CSRC)
sysside_wp1_VFLAGS    := -GNUM_WP=1
sysside_wp3_TOP       := tb_sysside
sysside_wp3_VSRC      := $(SYSSIDE_VSRC)
sysside_wp3_CSRC      := $(SYSSIDE_CSRC)
sysside_wp3_VFLAGS    := -GNUM_WP=3
sysside_narrow_TOP    := tb_sysside
sysside_narrow_VSRC   := $(SYSSIDE_VSRC)
sysside_narrow_CSRC   := $(SYSSIDE_CSRC)
sysside_narrow_VFLAGS := -GNUM_WP=3 -GADDR_W=12 -GDATA_W=7
