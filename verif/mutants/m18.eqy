# Deliberate test fault m18 of verif/mutants.tsv (the identification register's version
# field replaced by the literal 8'h02) is equivalent at the pins of imp_watch since the
# version became 0x02: IW_VERSION and the literal are the same constant. Run by
# scripts/mutants in the mutant's copy, the gold design from the unmutated copy beside it;
# default parameters (NUM_WP = 2), imp-watch's own RTL only.

[gold]
read_slang --std 1364-2005 -D SYNTHESIS -I ../unmutated/rtl ../unmutated/rtl/iw_*.v ../unmutated/rtl/imp_watch.v --top imp_watch
prep -flatten -top imp_watch

[gate]
read_slang --std 1364-2005 -D SYNTHESIS -I rtl rtl/iw_*.v rtl/imp_watch.v --top imp_watch
prep -flatten -top imp_watch

[strategy sat]
use sat
depth 5
