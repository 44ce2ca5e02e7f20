TESTS += host_arb
host_arb_TOP  := iw_host_arb
host_arb_VSRC := rtl/iw_host_arb.v verif/checkers/iw_host_arb_chk.sv
host_arb_CSRC := tests/unit/host_arb/tb_host_arb.cpp
