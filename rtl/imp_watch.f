+incdir+rtl
rtl/iw_sync.v
rtl/iw_rst_mux.v
rtl/iw_rst_sync.v
rtl/iw_tap_fsm.v
rtl/iw_tap_regs.v
rtl/iw_jchan_tck.v
rtl/iw_jchan_sys.v
rtl/iw_spi_shift.v
rtl/iw_spi_port.v
rtl/iw_host_arb.v
rtl/iw_dbg_regs.v
rtl/iw_wp_unit.v
rtl/iw_bus_sample.v
rtl/iw_halt_ctrl.v
rtl/iw_mailbox.v
rtl/imp_watch.v
