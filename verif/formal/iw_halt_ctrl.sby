# iw_halt_ctrl (release 2.0) at NUM_WP 1, 2 and 3: unbounded proofs (abc pdr, every
# failing assertion reported) and reachability of the covers.
[tasks]
prove_wp1
prove_wp2
prove_wp3
cover_wp1
cover_wp2
cover_wp3

[options]
prove_wp1: mode prove
prove_wp2: mode prove
prove_wp3: mode prove
cover_wp1: mode cover
cover_wp2: mode cover
cover_wp3: mode cover
cover_wp1: depth 8
cover_wp2: depth 8
cover_wp3: depth 8

[engines]
prove_wp1: abc --keep-going pdr
prove_wp2: abc --keep-going pdr
prove_wp3: abc --keep-going pdr
cover_wp1: smtbmc yices
cover_wp2: smtbmc yices
cover_wp3: smtbmc yices

[script]
prove_wp1: read_slang --std 1800-2017 -I . -G NUM_WP=1 iw_halt_ctrl.v iw_halt_ctrl_fv.sv --top iw_halt_ctrl_fv
cover_wp1: read_slang --std 1800-2017 -I . -G NUM_WP=1 iw_halt_ctrl.v iw_halt_ctrl_fv.sv --top iw_halt_ctrl_fv
prove_wp2: read_slang --std 1800-2017 -I . -G NUM_WP=2 iw_halt_ctrl.v iw_halt_ctrl_fv.sv --top iw_halt_ctrl_fv
cover_wp2: read_slang --std 1800-2017 -I . -G NUM_WP=2 iw_halt_ctrl.v iw_halt_ctrl_fv.sv --top iw_halt_ctrl_fv
prove_wp3: read_slang --std 1800-2017 -I . -G NUM_WP=3 iw_halt_ctrl.v iw_halt_ctrl_fv.sv --top iw_halt_ctrl_fv
cover_wp3: read_slang --std 1800-2017 -I . -G NUM_WP=3 iw_halt_ctrl.v iw_halt_ctrl_fv.sv --top iw_halt_ctrl_fv
prep -top iw_halt_ctrl_fv

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_halt_ctrl.v
iw_halt_ctrl_fv.sv
