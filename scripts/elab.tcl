# Reads a design with read_slang in each configuration (ELAB_CONFIGS: LABEL:NAME=VALUE,...),
# flattens it and writes Yosys' own check and latch reports for scripts/check-elab. Then
# synthesizes it (synth -flatten) and keeps the log, in which scripts/check-elab looks for
# a recoded state machine; in a top with imp-watch's TAP controller it proves on the
# synthesized design that TMS high reaches Test-Logic-Reset from every state.
set build $::env(ELAB_BUILD)
set top $::env(ELAB_TOP)
# The TAP controller's instance in each top that has one (scripts/check-elab has the same
# list and requires the proof of each).
array set tap_instances {imp_watch u_tap_fsm imp_bscan u_tap_fsm}
set tap [expr {[info exists tap_instances($top)] ? $tap_instances($top) : ""}]
# This Yosys, for the proofs that run in a process of their own.
set yosys_exe [expr {[file exists /proc/self/exe] ? [file readlink /proc/self/exe] : "yosys"}]

# Test-Logic-Reset as the shared constants give it.
set defs [open rtl/imp_watch_defs.vh]
set defs_text [read $defs]
close $defs
if {![regexp {localparam\s*\[3:0\]\s*IW_TAP_RESET\s*=\s*(4'[hbd][0-9a-fA-F_]+)\s*;} $defs_text -> tap_reset]} {
  error "no 4-bit IW_TAP_RESET in rtl/imp_watch_defs.vh"
}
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

  # synth's coarse part holds the FSM pass, the one that both implementation flows run
  # (imp_trace's behavioural RAM would take minutes in the fine part's memory mapping, and
  # no state machine is recoded there).
  yosys design -reset
  yosys read_slang --std 1364-2005 -f $::env(ELAB_FILELIST) --top $top {*}$param_args
  yosys hierarchy -check -top $top
  yosys tee -q -o $build/synth_$label.rpt synth -flatten -top $top -run :fine
  if {$tap eq ""} { continue }
  yosys tee -q -a $build/synth_$label.rpt synth -flatten -top $top -run fine:
  # TRST_n is held high in the proofs; async2sync lets sat take the flops with
  # asynchronous resets. Every flop starts free, so a proof covers every state, the
  # unreachable codes included: the state register must hold IW_TAP_RESET after five
  # edges (a recoded register, wider than 4 bits, stops the proof with a width error).
  # The proof runs in a Yosys of its own on the saved design, since sat -verify ends the
  # process that it fails in and the other configurations must still run; its log and
  # its exit status go to the judge.
  yosys async2sync
  yosys write_rtlil $build/tap_$label.il
  set report $build/tap_$label.rpt
  set proof "sat -seq 6 -set tms_i 1 -set trst_ni 1 -prove-skip 5\
      -prove $tap.tf_state_q $tap_reset -show $tap.tf_state_q -verify"
  set exit_status 0
  if {[catch {exec $yosys_exe -q -l $report -p "read_rtlil $build/tap_$label.il; $proof"} message options]} {
    set code [dict get $options -errorcode]
    set exit_status [expr {[lindex $code 0] eq "CHILDSTATUS" ? [lindex $code 2] : "none ($message)"}]
  }
  set log [open $report a]
  puts $log "elab: sat exit status $exit_status"
  close $log
}
