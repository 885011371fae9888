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
# Cells and area
# ----------------------------------------------------------------------------

# Logic cells and macros, without fill, tap and end-cap cells
set cells  0
set macros 0
set area   0.0
set dbu    [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {[string match CORE* $type] && $type ni {CORE_SPACER CORE_WELLTAP}} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "standard cells            $cells"
puts $report "macros                    $macros"
puts $report [format "cell and macro area       %.1f um2" $area]

# ----------------------------------------------------------------------------
# Timing at both corners
# ----------------------------------------------------------------------------

# One path per group comes back (clock, asynchronous, ports), so the worst
# is the smallest slack among them
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst    $slack
        set endpoint [get_full_name [get_property $path endpoint]]
      }
    }
    if {$worst eq ""} {
      lappend failures "no $check path at $corner"
      puts $report [format "%-4s %-5s slack          -" $corner $check]
      continue
    }
    puts $report [format "%-4s %-5s slack   %8.1f ps  %s" $corner $check $worst $endpoint]
    if {$worst < 0} {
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
