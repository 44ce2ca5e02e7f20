# iw_tap_regs with the real iw_tap_fsm: unbounded proof (abc pdr, every failing
# assertion reported), reachability of its covers, and a reach task whose one
# assertion must fail with a trace to a launch. TCK is a free input (both edges).
[tasks]
prove
cover
reach

[options]
prove: mode prove
cover: mode cover
cover: depth 64
reach: mode bmc
reach: depth 140
multiclock on

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices
reach: abc bmc3

[script]
prove: read_slang --std 1800-2017 -I . iw_tap_fsm.v iw_tap_regs.v iw_tap_regs_fv.sv --top iw_tap_regs_fv
cover: read_slang --std 1800-2017 -I . iw_tap_fsm.v iw_tap_regs.v iw_tap_regs_fv.sv --top iw_tap_regs_fv
reach: read_slang --std 1800-2017 -D FV_REACH -I . iw_tap_fsm.v iw_tap_regs.v iw_tap_regs_fv.sv --top iw_tap_regs_fv
prep -top iw_tap_regs_fv

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_tap_fsm.v
../../rtl/iw_tap_regs.v
iw_tap_regs_fv.sv
