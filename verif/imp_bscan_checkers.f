verif/checkers/ib_tap_regs_chk.sv
verif/checkers/ib_cell_upd_chk.sv
verif/checkers/ib_chain_chk.sv
