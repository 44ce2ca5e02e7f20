# TAP registers, decodes from the testbench's TAP model or from iw_tap_fsm (+use_fsm),
# a second instance with another IDCODE_VALUE; both units' checkers bound.
TESTS += tap_regs
tap_regs_TOP  := tb_tap_regs
tap_regs_VSRC := tests/unit/tap_regs/tb_tap_regs.sv rtl/iw_tap_fsm.v rtl/iw_tap_regs.v \
                 verif/checkers/iw_tap_fsm_chk.sv verif/checkers/iw_tap_regs_chk.sv
tap_regs_CSRC := tests/unit/tap_regs/tb_tap_regs.cpp
