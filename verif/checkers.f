verif/checkers/iw_tap_fsm_chk.sv
verif/checkers/iw_tap_regs_chk.sv
verif/checkers/iw_jchan_tck_chk.sv
verif/checkers/iw_jchan_sys_chk.sv
verif/checkers/iw_spi_shift_chk.sv
verif/checkers/iw_spi_port_chk.sv
verif/checkers/iw_host_arb_chk.sv
verif/checkers/iw_dbg_regs_chk.sv
verif/checkers/iw_bus_sample_chk.sv
verif/checkers/iw_wp_unit_chk.sv
verif/checkers/iw_halt_ctrl_chk.sv
verif/checkers/iw_mailbox_chk.sv
verif/checkers/imp_watch_chk.sv
