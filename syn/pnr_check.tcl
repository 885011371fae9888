# ============================================================================
# pnr_check.tcl : sign-off checks of the finished layout
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set failures {}
set report [open $::env(REPORTS_DIR)/jf_signoff.rpt w]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal net with two or more pins must carry wires
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted signal nets      $unrouted"
if {$unrouted != 0} {
  lappend failures "$unrouted unrouted nets"
}

# The router writes its report at the end of every run
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  lappend failures "no router DRC report"
  set drc_count -
} else {
  set file [open $drc_file]
  set drc_count [regexp -all -line {^\s*violation type} [read $file]]
  close $file
  if {$drc_count != 0} {
    lappend failures "$drc_count router DRC violations"
  }
}
puts $report "router DRC violations     $drc_count"

# ----------------------------------------------------------------------------
# Timing at both corners
# ----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] 0]
    if {$path eq ""} {
      lappend failures "no $check path at $corner"
      puts $report [format "%-4s %-5s slack          -" $corner $check]
      continue
    }
    set slack [get_property $path slack]
    puts $report [format "%-4s %-5s slack   %8.1f ps" $corner $check $slack]
    if {$slack < 0} {
      lappend failures "negative $check slack at $corner"
    }
  }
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
