TESTS += wp_unit
wp_unit_TOP    := iw_wp_unit
wp_unit_VSRC   := rtl/iw_wp_unit.v verif/checkers/iw_wp_unit_chk.sv
wp_unit_CSRC   := tests/unit/wp_unit/tb_wp_unit.cpp tests/common/iw_model.cpp
wp_unit_VFLAGS :=
