+incdir+rtl
rtl/iw_tap_fsm.v
rtl/ib_cell_obs.v
rtl/ib_cell_upd.v
rtl/ib_tap_regs.v
rtl/imp_bscan_chain.v
rtl/imp_bscan.v
