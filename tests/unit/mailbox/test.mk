# Mailbox alone against a C++ model of the two one-word mailboxes and their flags.
TESTS += mailbox
mailbox_TOP  := iw_mailbox
mailbox_VSRC := rtl/iw_mailbox.v verif/checkers/iw_mailbox_chk.sv
mailbox_CSRC := tests/unit/mailbox/tb_mailbox.cpp
