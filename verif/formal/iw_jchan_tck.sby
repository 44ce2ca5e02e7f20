# iw_jchan_tck with the formal model of iw_sync: unbounded proofs (abc pdr, every
# failing assertion reported) and reachability of their covers, with ack free (prove,
# cover) and with the TAP's scan order and a model of the system half (prove_peers,
# cover_peers), which adds that a launch never finds the channel busy. TCK (and the
# system clock of the peers tasks) is a free input (both edges are used).
[tasks]
prove
prove_peers
cover
cover_peers

[options]
prove: mode prove
prove_peers: mode prove
cover: mode cover
cover: depth 24
cover_peers: mode cover
cover_peers: depth 32
multiclock on

[engines]
prove: abc --keep-going pdr
prove_peers: abc --keep-going pdr
cover: smtbmc yices
cover_peers: smtbmc yices

[script]
prove: read_slang --std 1800-2017 -I . iw_sync_fv.sv iw_rst_mux.v iw_rst_sync.v iw_jchan_tck.v iw_jchan_tck_fv.sv --top iw_jchan_tck_fv
cover: read_slang --std 1800-2017 -I . iw_sync_fv.sv iw_rst_mux.v iw_rst_sync.v iw_jchan_tck.v iw_jchan_tck_fv.sv --top iw_jchan_tck_fv
prove_peers: read_slang --std 1800-2017 -I . -G FV_PEERS=1 iw_sync_fv.sv iw_rst_mux.v iw_rst_sync.v iw_jchan_tck.v iw_jchan_tck_fv.sv --top iw_jchan_tck_fv
cover_peers: read_slang --std 1800-2017 -I . -G FV_PEERS=1 iw_sync_fv.sv iw_rst_mux.v iw_rst_sync.v iw_jchan_tck.v iw_jchan_tck_fv.sv --top iw_jchan_tck_fv
prep -top iw_jchan_tck_fv

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_rst_mux.v
../../rtl/iw_rst_sync.v
../../rtl/iw_jchan_tck.v
iw_sync_fv.sv
iw_jchan_tck_fv.sv
