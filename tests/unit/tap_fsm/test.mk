# TAP controller alone: the state flop is read through the public-signal interface
# so that every transition is compared with the testbench's state-graph model.
TESTS += tap_fsm
tap_fsm_TOP    := iw_tap_fsm
tap_fsm_VSRC   := rtl/iw_tap_fsm.v verif/checkers/iw_tap_fsm_chk.sv
tap_fsm_CSRC   := tests/unit/tap_fsm/tb_tap_fsm.cpp
tap_fsm_VFLAGS := --public-flat-rw
