# iw_jchan_sys with the formal model of iw_sync: unbounded proof (abc pdr, every
# failing assertion reported) and reachability of its covers, against a two-phase
# model of the TCK half.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -I . iw_sync_fv.sv iw_jchan_sys.v iw_jchan_sys_fv.sv --top iw_jchan_sys_fv
prep -top iw_jchan_sys_fv

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_jchan_sys.v
iw_sync_fv.sv
iw_jchan_sys_fv.sv
