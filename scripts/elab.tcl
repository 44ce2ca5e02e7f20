# Reads a design with read_slang in each configuration (ELAB_CONFIGS: LABEL:NAME=VALUE,...),
# flattens it and writes Yosys' own check and latch reports for scripts/check-elab.
set build $::env(ELAB_BUILD)
set top $::env(ELAB_TOP)
foreach config $::env(ELAB_CONFIGS) {
  lassign [split $config :] label params
  set param_args {}
  foreach param [split $params ,] {
    if {$param ne ""} { lappend param_args -G $param }
  }
  yosys design -reset
  yosys read_slang --std 1364-2005 -f $::env(ELAB_FILELIST) --top $top {*}$param_args
  yosys hierarchy -check -top $top
  yosys proc
  yosys flatten
  yosys opt_clean
  yosys tee -q -o $build/check_$label.rpt check
  yosys tee -q -o $build/latch_$label.rpt select -count t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  yosys tee -q -o $build/stat_$label.rpt stat
}
