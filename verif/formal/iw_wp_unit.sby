# iw_wp_unit (release 2.0) at the default widths and at ADDR_W 12, DATA_W 7: unbounded
# proofs (abc pdr, every failing assertion reported) and reachability of the covers.
[tasks]
prove_default
prove_narrow
cover_default
cover_narrow

[options]
prove_default: mode prove
prove_narrow: mode prove
cover_default: mode cover
cover_default: depth 12
cover_narrow: mode cover
cover_narrow: depth 12

[engines]
prove_default: abc --keep-going pdr
prove_narrow: abc --keep-going pdr
cover_default: smtbmc yices
cover_narrow: smtbmc yices

[script]
prove_default: read_slang --std 1800-2017 -I . iw_wp_unit.v iw_wp_unit_fv.sv --top iw_wp_unit_fv
cover_default: read_slang --std 1800-2017 -I . iw_wp_unit.v iw_wp_unit_fv.sv --top iw_wp_unit_fv
prove_narrow: read_slang --std 1800-2017 -I . -G ADDR_W=12 -G DATA_W=7 iw_wp_unit.v iw_wp_unit_fv.sv --top iw_wp_unit_fv
cover_narrow: read_slang --std 1800-2017 -I . -G ADDR_W=12 -G DATA_W=7 iw_wp_unit.v iw_wp_unit_fv.sv --top iw_wp_unit_fv
prep -top iw_wp_unit_fv

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_wp_unit.v
iw_wp_unit_fv.sv
