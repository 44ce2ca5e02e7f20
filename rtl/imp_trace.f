+incdir+rtl
rtl/iw_sync.v
rtl/iw_rst_mux.v
rtl/iw_rst_sync.v
rtl/it_bus_sample.v
rtl/it_trig.v
rtl/it_regs.v
rtl/it_capture.v
rtl/it_readout.v
rtl/it_ram_arb.v
rtl/it_ram_1p.v
rtl/imp_trace.v
