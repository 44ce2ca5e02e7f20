# iw_dbg_regs at NUM_WP 1, 2 and 3: unbounded proof (abc pdr, every failing assertion
# reported) and reachability of its covers, per value.
[tasks]
prove_wp1: prove wp1
prove_wp2: prove wp2
prove_wp3: prove wp3
cover_wp1: cover wp1
cover_wp2: cover wp2
cover_wp3: cover wp3

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
wp1: read_slang --std 1800-2017 -I . -G NUM_WP=1 iw_dbg_regs.v iw_dbg_regs_fv.sv --top iw_dbg_regs_fv
wp2: read_slang --std 1800-2017 -I . -G NUM_WP=2 iw_dbg_regs.v iw_dbg_regs_fv.sv --top iw_dbg_regs_fv
wp3: read_slang --std 1800-2017 -I . -G NUM_WP=3 iw_dbg_regs.v iw_dbg_regs_fv.sv --top iw_dbg_regs_fv
prep -top iw_dbg_regs_fv

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_dbg_regs.v
iw_dbg_regs_fv.sv
