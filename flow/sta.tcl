# Pre-placement static timing of a synthesized block (STA_TOP, constraints STA_SDC, clocks
# STA_CLOCKS) at the ASAP7 slow corner. Writes its reports and a one-line-per-check
# summary to STA_BUILD and exits 1 on a negative slack, a check_setup finding, an
# uncovered crossing, a crossing bound that times no path, or any error.
set build $::env(STA_BUILD)
set top $::env(STA_TOP)
set clocks $::env(STA_CLOCKS)
set failed 0
set summary [open $build/sta_summary.rpt w]

proc note {line} {
  puts $::summary $line
  puts "sta: $line"
}

proc ps {time} { return [sta::format_time $time 1] }

proc path_text {path_end} {
  set start [get_full_name [[[$path_end path] start_path] pin]]
  set end [get_full_name [$path_end pin]]
  return "$start -> $end, slack [ps [$path_end slack]] ps"
}

proc run {} {
  global build top clocks failed

  foreach lib [lsort [glob $build/lib/*.lib]] { read_liberty $lib }
  read_verilog $build/$top.v
  link_design $top
  read_sdc $::env(STA_SDC)
  # The clocks of the constraints are the ones the block was declared with.
  set declared {}
  foreach clk [all_clocks] { lappend declared [get_name $clk] }
  set declared [lsort $declared]
  if {$declared ne [lsort $clocks]} {
    error "clocks of the constraints ($declared) are not STA_CLOCKS ($clocks)"
  }

  # Before placement each synchronized reset is one unbuffered net of several hundred
  # loads, so its recovery and removal figures mean nothing yet: timing here is data
  # pins only. Recovery and removal belong to a run after placement, once the reset
  # trees are buffered; this check does not time them.
  set ::sta_recovery_removal_checks_enabled 0
  note "recovery/removal checks: off before placement (resets unbuffered)"

  # Every check_setup finding fails: no clock, missing port delays, unconstrained
  # endpoints, loops, multiple clocks.
  check_setup -verbose > $build/check_setup.rpt
  set channel [open $build/check_setup.rpt]
  set findings [string trim [read $channel]]
  close $channel
  set finding_count [llength [regexp -all -inline -line {^Warning.*$} $findings]]
  if {$findings ne "" && $finding_count == 0} { set finding_count 1 }
  note "check_setup findings: $finding_count"
  set unconstrained 0
  regexp {There (?:are|is) (\d+) unconstrained endpoint} $findings -> unconstrained
  note "unconstrained endpoints: $unconstrained"
  if {$finding_count > 0} { set failed 1 }

  # Worst setup slack per clock: the clock's own paths (its path group) and, apart, the
  # crossing bounds that end in it (the set_max_delay group).
  # One clock has no crossing, and so no crossing bound to report.
  foreach clk $clocks {
    set groups [list "worst setup slack $clk" $clk]
    if {[llength $clocks] > 1} { lappend groups "worst crossing bound into $clk" {path delay} }
    foreach {label group} $groups {
      set ends [find_timing_paths -to [get_clocks $clk] -path_delay max \
          -path_group [list $group] -group_path_count 1 -endpoint_path_count 1]
      if {[llength $ends] == 0} {
        note "$label: no path"
        set failed 1
        continue
      }
      set worst [lindex $ends 0]
      note "$label: [path_text $worst]"
      if {[$worst slack] < 0} { set failed 1 }
    }
  }

  # Every crossing bound of the constraints must time at least one path; a bound whose
  # registers or clocks no longer meet (or that another exception overrides) fails.
  set idle 0
  if {![info exists ::iw_crossing_bounds]} { set ::iw_crossing_bounds {} }
  foreach bound $::iw_crossing_bounds {
    lassign $bound from to
    set ends [find_timing_paths -from $from -to $to -path_delay max -group_path_count 1]
    if {[llength $ends] == 0 || ![[lindex $ends 0] is_path_delay]} {
      incr idle
      puts "sta: crossing bound times no path: from [get_full_name [lindex $from 0]]"
    }
  }
  note "crossing bounds: [llength $::iw_crossing_bounds], not in force: $idle"
  if {$idle > 0 || ([llength $clocks] > 1 && [llength $::iw_crossing_bounds] == 0)} {
    set failed 1
  }

  set holds [find_timing_paths -path_delay min -group_path_count 1 \
      -endpoint_path_count 1 -sort_by_slack]
  if {[llength $holds] == 0} {
    note "worst hold slack: no path"
    set failed 1
  } else {
    set worst [lindex $holds 0]
    note "worst hold slack (ideal clocks): [path_text $worst]"
    if {[$worst slack] < 0} { set failed 1 }
  }

  # A crossing must be covered by an exception of the constraints. With -allow_paths, a
  # crossing without one is timed against an arbitrary edge pair of the two clocks; it
  # is listed here and fails.
  set uncovered 0
  foreach from_clk $clocks {
    foreach to_clk $clocks {
      if {$from_clk eq $to_clk} { continue }
      foreach path_end [find_timing_paths -from [get_clocks $from_clk] \
          -to [get_clocks $to_clk] -path_delay min_max -group_path_count 100000 \
          -endpoint_path_count 1 -unique_paths_to_endpoint] {
        if {![$path_end is_path_delay]} {
          incr uncovered
          puts "sta: uncovered crossing $from_clk -> $to_clk: [path_text $path_end]"
        }
      }
    }
  }
  note "uncovered crossings: $uncovered"
  if {$uncovered > 0} { set failed 1 }

  # The worst path of each path group in full, and the five worst endpoints of each.
  report_checks -path_delay max -format full_clock_expanded -fields {slew cap fanout} \
      -digits 1 > $build/worst_paths.rpt
  set worst [lindex [find_timing_paths -path_delay max -sort_by_slack] 0]
  note "worst path: [path_text $worst]"
  if {[$worst slack] < 0} { set failed 1 }
  report_checks -path_delay max -group_path_count 5 -format end > $build/path_groups.rpt
}

if {[catch run message]} {
  note "error: $message"
  set failed 1
}
note "result: [expr {$failed ? {FAIL} : {PASS}}]"
close $summary
exit $failed
