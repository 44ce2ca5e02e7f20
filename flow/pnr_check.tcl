# Routed block check, run inside the stock flow on its final database, SDC and
# extracted parasitics. Writes one summary line per figure to PNR_REPORT_DIR and exits 1
# on an unrouted net, a router DRC violation, a check_setup finding, an untimed output, a
# set of tied outputs other than the expected one, a clock other than the specified ones,
# or a negative setup or hold slack at any corner.
set report_dir $::env(PNR_REPORT_DIR)
# The block's clocks and their periods in ps, as PNR_CLOCKS gives them (NAME PERIOD ...).
set clock_periods $::env(PNR_CLOCKS)
set failed 0
set summary [open $report_dir/pnr_summary.rpt w]

proc note {line} {
  puts $::summary $line
  puts "pnr: $line"
}

proc ps {time} { return [sta::format_time $time 1] }

proc path_text {path_end} {
  set start [get_full_name [[[$path_end path] start_path] pin]]
  set end [get_full_name [$path_end pin]]
  return "$start -> $end, slack [ps [$path_end slack]] ps"
}

# The router's own count, from its metrics and from its violation report; a missing
# figure, a disagreement or a report line of unknown form fails.
proc drc_count {} {
  set channel [open $::env(LOG_DIR)/5_2_route.json]
  set metrics [read $channel]
  close $channel
  if {![regexp {"detailedroute__route__drc_errors":\s*(\d+)} $metrics -> count]} {
    error "no detailedroute__route__drc_errors in 5_2_route.json"
  }
  set channel [open $::env(REPORTS_DIR)/5_route_drc.rpt]
  set listed 0
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^violation type:} $line]} {
      incr listed
    } elseif {![regexp {^(\s+srcs:.*|\s+bbox = .* on Layer .*|\s*)$} $line]} {
      close $channel
      error "5_route_drc.rpt: unparsed line '$line'"
    }
  }
  close $channel
  if {$listed != $count} {
    error "router metrics count $count violations, its report lists $listed"
  }
  return $count
}

# True when the port's net is driven by a tie cell, directly or through buffers and
# inverters that the flow inserted.
proc output_is_tied {port_name} {
  set bterm [[ord::get_db_block] findBTerm $port_name]
  if {$bterm eq "NULL"} { return 0 }
  set net [$bterm getNet]
  for {set depth 0} {$depth < 8 && $net ne "NULL"} {incr depth} {
    set driver ""
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} { set driver [$iterm getInst] }
    }
    if {$driver eq ""} { return 0 }
    set master [[$driver getMaster] getName]
    if {[regexp {^TIE(HI|LO)} $master]} { return 1 }
    if {![regexp {^(BUF|HB|INV)} $master]} { return 0 }
    set next "NULL"
    foreach iterm [$driver getITerms] {
      if {[$iterm isInputSignal]} { set next [$iterm getNet] }
    }
    set net $next
  }
  return 0
}

# The names in the first list and not in the second.
proc names_not_in {names others} {
  set out {}
  foreach name $names {
    if {$name ni $others} { lappend out $name }
  }
  return $out
}

proc run {} {
  global clock_periods failed

  # The outputs that this block and configuration leave to a constant, as PNR_TIED names
  # them (empty for none); the variable itself must be there.
  if {![info exists ::env(PNR_TIED)]} { error "PNR_TIED is not set" }
  set expected_tied [lsort -unique $::env(PNR_TIED)]

  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
  # The resets are buffered by now, so their recovery and removal checks are timed.
  set ::sta_recovery_removal_checks_enabled 1
  note "recovery/removal checks: on"

  set clocks {}
  foreach clk [get_clocks *] {
    lappend clocks [get_name $clk] [expr {round([get_property $clk period])}]
  }
  note "clocks: $clocks"
  if {[lsort -stride 2 $clocks] ne [lsort -stride 2 $clock_periods]} { set failed 1 }

  # Any finding fails: a port without a delay, an unconstrained endpoint, a loop.
  check_setup -verbose > $::report_dir/check_setup.rpt
  set channel [open $::report_dir/check_setup.rpt]
  set findings [string trim [read $channel]]
  close $channel
  set finding_count [llength [regexp -all -inline -line {^Warning.*$} $findings]]
  if {$findings ne "" && $finding_count == 0} { set finding_count 1 }
  note "check_setup findings: $finding_count"
  if {$finding_count > 0} { set failed 1 }

  # check_setup finds an input without a delay but not an output: each output must end a
  # timed path.
  # An output tied to a constant (a port of an option left out, such as imp-watch's
  # external boundary-scan port with EXT_BSCAN = 0) has no path to time; it is counted
  # apart, only when the netlist shows its driver to be a tie cell, and the tied set must
  # be the expected one: a functional output that synthesis reduced to a constant fails,
  # and so does an expected one that is not tied.
  set untimed {}
  set tied {}
  foreach port [all_outputs] {
    if {[llength [find_timing_paths -to $port -path_delay max]] == 0} {
      if {[output_is_tied [get_full_name $port]]} {
        lappend tied [get_full_name $port]
      } else {
        lappend untimed [get_full_name $port]
      }
    }
  }
  note [string trim "outputs without a timed path: [llength $untimed] $untimed"]
  set tied [lsort $tied]
  note [string trim "outputs tied to a constant: [llength $tied] $tied"]
  if {[llength $untimed] > 0} { set failed 1 }
  set unexpected [names_not_in $tied $expected_tied]
  set missing [names_not_in $expected_tied $tied]
  note [string trim "tied outputs not expected: [llength $unexpected] $unexpected"]
  note [string trim "expected tied outputs not tied: [llength $missing] $missing"]
  if {[llength $unexpected] > 0 || [llength $missing] > 0} { set failed 1 }

  # A signal net with two or more pins needs wires; nets of one pin have nothing to route.
  set routed 0
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
    if {[$net getWire] eq "NULL"} {
      if {[incr unrouted] <= 10} { puts "pnr: unrouted net [$net getName]" }
    } else {
      incr routed
    }
  }
  note "nets routed: $routed"
  note "unrouted nets: $unrouted"
  if {$unrouted > 0 || $routed == 0 || ![design_is_routed]} { set failed 1 }

  set violations [drc_count]
  note "router DRC violations: $violations"
  if {$violations > 0} { set failed 1 }

  foreach corner $::env(CORNERS) {
    foreach {check min_max} {setup max hold min} {
      # The slack queries come first: they may search again, and a search frees the
      # path ends found before it.
      set worst [sta::worst_slack -scene $corner -$min_max]
      set tns [sta::total_negative_slack -scene $corner -$min_max]
      set ends [find_timing_paths -path_delay $min_max -scenes $corner -sort_by_slack \
          -group_path_count 1 -endpoint_path_count 1]
      if {[llength $ends] == 0} {
        note "$check $corner: no path"
        set failed 1
        continue
      }
      note "$check $corner: worst slack [format %.1f $worst] ps, tns [format %.1f $tns]\
          ps, worst path [path_text [lindex $ends 0]]"
      if {$worst < 0 || $tns < 0} { set failed 1 }
      report_checks -path_delay $min_max -scenes $corner -group_path_count 5 \
          -format end > $::report_dir/${check}_${corner}_ends.rpt
      report_checks -path_delay $min_max -scenes $corner -format full_clock_expanded \
          -fields {slew cap fanout} -digits 1 > $::report_dir/${check}_${corner}_paths.rpt
    }
  }
}

if {[catch run message]} {
  note "error: $message"
  set failed 1
}
note "result: [expr {$failed ? {FAIL} : {PASS}}]"
close $summary
exit $failed
