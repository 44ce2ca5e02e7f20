# iw_bus_sample at the default widths: unbounded proof (abc pdr, every failing assertion
# reported) and reachability of its covers.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -I . iw_bus_sample.v iw_bus_sample_fv.sv --top iw_bus_sample_fv
prep -top iw_bus_sample_fv

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_bus_sample.v
iw_bus_sample_fv.sv
