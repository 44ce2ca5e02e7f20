# Deliberate test fault m30 of verif/mutants.tsv (the arbiter's idle write data all ones
# instead of 0) is equivalent at the pins of imp_watch: every consumer of the write data
# is qualified by the access valid. Run by scripts/mutants in the mutant's copy, the
# gold design from the unmutated copy beside it; default parameters (NUM_WP = 2).
# The write data and the decodes between the access valid and the registers it loads
# stay unmatched, so that each proof holds the valid and the data together.

[gold]
read_slang --std 1364-2005 -D SYNTHESIS -I ../unmutated/rtl ../unmutated/rtl/*.v --top imp_watch
prep -flatten -top imp_watch

[gate]
read_slang --std 1364-2005 -D SYNTHESIS -I rtl rtl/*.v --top imp_watch
prep -flatten -top imp_watch

[match *]
gold-nomatch *wdata*
gold-nomatch *ha_acc_*
gold-nomatch *dr_wr*
gold-nomatch *wr_en*
gold-nomatch *mb_push*
gold-nomatch *_clr*
gold-nomatch *ctrl_d*
gold-nomatch *sticky_d*
gold-nomatch *h2c_data_d*
gold-nomatch *h2c_accept*

[strategy sat]
use sat
depth 5
