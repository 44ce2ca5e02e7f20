# iw_halt_ctrl at the default NUM_WP: unbounded proof (abc pdr, every failing
# assertion reported) and reachability of its covers.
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
read_slang --std 1800-2017 -I . iw_halt_ctrl.v iw_halt_ctrl_fv.sv --top iw_halt_ctrl_fv
prep -top iw_halt_ctrl_fv

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_halt_ctrl.v
iw_halt_ctrl_fv.sv
