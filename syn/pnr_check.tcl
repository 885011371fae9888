# ============================================================================
# pnr_check.tcl : sign-off figures of the finished layout
# ============================================================================

# The report is opened first, so a check that stops early leaves FAIL and
# never an older PASS
set report   [open $::env(REPORTS_DIR)/jf_signoff.rpt w]
set failures {}

# A figure that is missing or not a number fails like one out of limit
proc figure {name value test} {
  puts $::report [format "%-24s %s" $name $value]
  if {![string is double -strict $value] || ![expr "$value $test"]} {
    lappend ::failures $name
  }
}

# Smallest slack over the path groups of a slack_only report
proc group_slack {args} {
  sta::with_output_to_variable text [list report_check_types {*}$args -format slack_only]
  set worst -
  foreach {line slack} [regexp -all -inline -line {^\S+\s+(-?[0-9.]+)$} $text] {
    if {$worst eq "-" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

proc run_checks {} {
  # Router violations after the last iteration, from the flow's metrics
  set file [open $::env(LOG_DIR)/5_2_route.json]
  set counts [regexp -all -inline {"detailedroute__route__drc_errors":\s*(\d+)} [read $file]]
  close $file
  figure "router DRC violations" [expr {[llength $counts] ? [lindex $counts end] : "-"}] "== 0"

  # Final layout with extracted parasitics, timed against the SDC of the
  # repository rather than the copy the run started with, so that a later
  # change of a boundary time is checked on the layouts it moves
  file copy -force $::env(SDC_FILE) $::env(RESULTS_DIR)/jf_signoff.sdc
  load_design 6_final.odb jf_signoff.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]

  figure "design_is_routed" [design_is_routed -verbose] "== 1"
  figure "check_placement" [expr {![catch {check_placement -verbose}]}] "== 1"

  # Ports without delays, unclocked registers, loops and unconstrained
  # endpoints. Port delays on the virtual clock count as constraints.
  set clean [sta::with_output_to_variable text {check_setup -verbose}]
  puts -nonewline $text
  figure "check_setup warnings" [regexp -all -line {^Warning} $text] "== 0"
  figure "check_setup passed" $clean "== 1"

  foreach corner {WC BC} {
    figure "$corner setup slack (ps)" [group_slack -scenes $corner -max_delay -recovery] ">= 0"
    figure "$corner hold slack (ps)" [group_slack -scenes $corner -min_delay -removal] ">= 0"
  }
}

if {[catch {source $::env(SCRIPTS_DIR)/load.tcl; run_checks} message]} {
  lappend failures "check stopped: [lindex [split $message \n] 0]"
}

if {[llength $failures] == 0} {
  puts $report "PASS"
} else {
  puts $report "FAIL: [join $failures {, }]"
}
close $report

set file [open $::env(REPORTS_DIR)/jf_signoff.rpt]
puts [read $file]
close $file
if {[llength $failures] != 0} {
  exit 1
}
