# iw_wp_unit at the default widths and at narrow ones (ADDR_W 12, DATA_W 7): unbounded
# proof (abc pdr, every failing assertion reported) and reachability of its covers.
[tasks]
prove: prove wide
cover: cover wide
prove_narrow: prove narrow
cover_narrow: cover narrow

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
wide: read_slang --std 1800-2017 -I . iw_wp_unit.v iw_wp_unit_fv.sv --top iw_wp_unit_fv
narrow: read_slang --std 1800-2017 -I . -G ADDR_W=12 -G DATA_W=7 iw_wp_unit.v iw_wp_unit_fv.sv --top iw_wp_unit_fv
prep -top iw_wp_unit_fv

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_wp_unit.v
iw_wp_unit_fv.sv
