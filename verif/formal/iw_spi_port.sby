# iw_spi_port with the formal model of iw_sync: unbounded proof (abc pdr, every
# failing assertion reported) and reachability of its covers.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -I . iw_sync_fv.sv iw_rst_mux.v iw_spi_port.v iw_spi_port_fv.sv --top iw_spi_port_fv
prep -top iw_spi_port_fv

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_rst_mux.v
../../rtl/iw_spi_port.v
iw_sync_fv.sv
iw_spi_port_fv.sv
