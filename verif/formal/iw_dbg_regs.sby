# iw_dbg_regs (release 2.0) at NUM_WP 1, 2 and 3, at NUM_WP 2 with EXT_BSCAN 1 and at
# NUM_WP 3 with ADDR_W 12, DATA_W 7: unbounded proofs (abc pdr, every failing assertion
# reported) and reachability of the covers.
[tasks]
prove_wp1
prove_wp2
prove_wp3
prove_wp2_bscan
prove_narrow
cover_wp1
cover_wp2
cover_wp3

[options]
prove_wp1: mode prove
prove_wp2: mode prove
prove_wp3: mode prove
prove_wp2_bscan: mode prove
prove_narrow: mode prove
cover_wp1: mode cover
cover_wp1: depth 10
cover_wp2: mode cover
cover_wp2: depth 10
cover_wp3: mode cover
cover_wp3: depth 10

[engines]
prove_wp1: abc --keep-going pdr
prove_wp2: abc --keep-going pdr
prove_wp3: abc --keep-going pdr
prove_wp2_bscan: abc --keep-going pdr
prove_narrow: abc --keep-going pdr
cover_wp1: smtbmc yices
cover_wp2: smtbmc yices
cover_wp3: smtbmc yices

[script]
prove_wp1: read_slang --std 1800-2017 -I . -G NUM_WP=1 iw_dbg_regs.v iw_dbg_regs_fv.sv --top iw_dbg_regs_fv
prove_wp2: read_slang --std 1800-2017 -I . -G NUM_WP=2 iw_dbg_regs.v iw_dbg_regs_fv.sv --top iw_dbg_regs_fv
prove_wp3: read_slang --std 1800-2017 -I . -G NUM_WP=3 iw_dbg_regs.v iw_dbg_regs_fv.sv --top iw_dbg_regs_fv
prove_wp2_bscan: read_slang --std 1800-2017 -I . -G NUM_WP=2 -G EXT_BSCAN=1 iw_dbg_regs.v iw_dbg_regs_fv.sv --top iw_dbg_regs_fv
prove_narrow: read_slang --std 1800-2017 -I . -G NUM_WP=3 -G ADDR_W=12 -G DATA_W=7 iw_dbg_regs.v iw_dbg_regs_fv.sv --top iw_dbg_regs_fv
cover_wp1: read_slang --std 1800-2017 -I . -G NUM_WP=1 iw_dbg_regs.v iw_dbg_regs_fv.sv --top iw_dbg_regs_fv
cover_wp2: read_slang --std 1800-2017 -I . -G NUM_WP=2 iw_dbg_regs.v iw_dbg_regs_fv.sv --top iw_dbg_regs_fv
cover_wp3: read_slang --std 1800-2017 -I . -G NUM_WP=3 iw_dbg_regs.v iw_dbg_regs_fv.sv --top iw_dbg_regs_fv
prep -top iw_dbg_regs_fv

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_dbg_regs.v
iw_dbg_regs_fv.sv
