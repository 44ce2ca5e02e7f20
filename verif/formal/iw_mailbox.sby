# iw_mailbox: unbounded proof (abc pdr, every failing assertion reported) and
# reachability of its covers.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -I . iw_mailbox.v iw_mailbox_fv.sv --top iw_mailbox_fv
prep -top iw_mailbox_fv

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_mailbox.v
iw_mailbox_fv.sv
