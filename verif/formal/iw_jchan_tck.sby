# iw_jchan_tck with the formal model of iw_sync: unbounded proof (abc pdr, every
# failing assertion reported) and reachability of its covers. TCK is a free input
# (both edges are used).
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
multiclock on

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -I . iw_sync_fv.sv iw_rst_mux.v iw_rst_sync.v iw_jchan_tck.v iw_jchan_tck_fv.sv --top iw_jchan_tck_fv
prep -top iw_jchan_tck_fv

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_rst_mux.v
../../rtl/iw_rst_sync.v
../../rtl/iw_jchan_tck.v
iw_sync_fv.sv
iw_jchan_tck_fv.sv
