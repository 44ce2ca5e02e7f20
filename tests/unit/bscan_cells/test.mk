# Boundary-scan cells alone: ib_cell_obs and ib_cell_upd with SAFE 0 and 1, decodes as
# a TAP gives them, against the cell model written from the specification.
TESTS += bscan_cells
bscan_cells_TOP  := tb_bscan_cells
bscan_cells_VSRC  = rtl/ib_cell_obs.v rtl/ib_cell_upd.v tests/unit/bscan_cells/tb_bscan_cells.sv \
                    $(filter %ib_cell_upd_chk.sv,$(IBV_CHK_FILES))
bscan_cells_CSRC := tests/unit/bscan_cells/tb_bscan_cells.cpp
