# Reads the whole design with read_slang for each legal NUM_WP, flattens it and
# writes Yosys' own check and latch reports for scripts/check-elab to judge.
set build $::env(ELAB_BUILD)
foreach num_wp {1 2 3} {
  yosys design -reset
  yosys read_slang --std 1364-2005 -f rtl/imp_watch.f --top imp_watch -G NUM_WP=$num_wp
  yosys hierarchy -check -top imp_watch
  yosys proc
  yosys flatten
  yosys opt_clean
  yosys tee -q -o $build/check_wp$num_wp.rpt check
  yosys tee -q -o $build/latch_wp$num_wp.rpt select -count t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  yosys tee -q -o $build/stat_wp$num_wp.rpt stat
}
