# ============================================================================
# pnr_check.tcl : sign-off checks of the finished layout
# ============================================================================

# The report is opened before anything is read, so a run that stops early
# leaves a FAIL line and never an older PASS
set failures {}
set report [open $::env(REPORTS_DIR)/jf_signoff.rpt w]

proc fail {reason} {
  lappend ::failures $reason
}

proc row {name value} {
  puts $::report [format "%-25s %s" $name $value]
}

# A count that must be zero
proc row_zero {name count reason} {
  row $name $count
  if {$count != 0} {
    fail "$count $reason"
  }
}

# ----------------------------------------------------------------------------
# Layout, constraints and parasitics
# ----------------------------------------------------------------------------

# The project SDC is read, not the copy the flow wrote, so the layout is
# timed at the stated clock and port delays whatever the flow was given
proc load_layout {} {
  set layout $::env(RESULTS_DIR)/6_final.odb
  if {![file exists $layout]} {
    fail "no final layout"
    return 0
  }
  if {![info exists ::env(SDC_FILE)] || ![file exists $::env(SDC_FILE)]} {
    fail "no SDC"
    return 0
  }

  source_env_var_if_exists PLATFORM_TCL
  source $::env(SCRIPTS_DIR)/read_liberty.tcl
  log_cmd read_db {*}[hier_options] $layout
  log_cmd read_sdc $::env(SDC_FILE)
  if {[file exists $::env(PLATFORM_DIR)/derate.tcl]} {
    log_cmd source $::env(PLATFORM_DIR)/derate.tcl
  }
  set_propagated_clock [all_clocks]
  return 1
}

# A driver name as STA prints it, an instance pin or a port
proc find_driver_pin {block name} {
  set slash [string last / $name]
  if {$slash < 0} {
    return [$block findBTerm $name]
  }
  set inst [$block findInst [string range $name 0 [expr {$slash - 1}]]]
  if {$inst eq "NULL"} {
    return NULL
  }
  return [$inst findITerm [string range $name [expr {$slash + 1}] end]]
}

# Extraction writes the SPEF after the final layout, so an older SPEF
# belongs to an earlier run
proc load_parasitics {} {
  set layout $::env(RESULTS_DIR)/6_final.odb
  set spef   $::env(RESULTS_DIR)/6_final.spef
  if {![file exists $spef]} {
    fail "no parasitics"
    row "unannotated nets" -
    return
  }
  if {[file mtime $spef] < [file mtime $layout]} {
    fail "parasitics older than the layout"
  }
  read_spef $spef

  # Drivers without a load (clkload cells, unused inputs) carry no
  # parasitics and are left out. A partly annotated net counts as one.
  sta::with_output_to_variable text {
    report_parasitic_annotation -report_unannotated
  }
  if {![regexp {Found \d+ unannotated drivers} $text]
      || ![regexp {Found (\d+) partially unannotated drivers} $text -> partial]} {
    fail "parasitic annotation not reported"
    row "unannotated nets" -
    return
  }
  set block [ord::get_db_block]
  set unannotated $partial
  set listing 0
  foreach line [split $text "\n"] {
    if {[string match "Found *" $line]} {
      set listing [regexp {^Found \d+ unannotated} $line]
      continue
    }
    set name [string trim $line]
    if {!$listing || $name eq ""} {
      continue
    }
    set pin [find_driver_pin $block $name]
    if {$pin eq "NULL"} {
      incr unannotated
      continue
    }
    set net [$pin getNet]
    if {$net ne "NULL" && [llength [$net getITerms]] + [llength [$net getBTerms]] >= 2} {
      incr unannotated
    }
  }
  row_zero "unannotated nets" $unannotated "nets without parasitics"
}

# ----------------------------------------------------------------------------
# Routing and placement
# ----------------------------------------------------------------------------

# Clock and reset nets count as signal nets here, only supply nets are left out
proc check_wires {} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins >= 2 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  row_zero "unrouted signal nets" $unrouted "unrouted nets"
}

# One shape of a pin, wire segment or via as {layer xlo ylo xhi yhi node}
proc shape {layer box node {x 0} {y 0}} {
  list $layer [expr {[$box xMin] + $x}] [expr {[$box yMin] + $y}] \
    [expr {[$box xMax] + $x}] [expr {[$box yMax] + $y}] $node
}

proc find_root {node} {
  upvar 1 parent parent
  while {$parent($node) != $node} {
    set node $parent($node)
  }
  return $node
}

# Pins and wire shapes on one layer that overlap or share an edge are joined.
# A routed net must come out as one piece, so a pin cut off and a floating
# piece of wire both fail it, and a wire that reads as no shape, or wires
# without a pin, give 0.
proc count_pieces {net} {
  set shapes {}
  set node   0
  foreach iterm [$net getITerms] {
    foreach geometry [$iterm getGeometries] {
      lappend shapes [shape {*}$geometry $node]
    }
    incr node
  }
  foreach bterm [$net getBTerms] {
    foreach bpin [$bterm getBPins] {
      foreach box [$bpin getBoxes] {
        lappend shapes [shape [$box getTechLayer] $box $node]
      }
    }
    incr node
  }
  set pins $node

  $::wire_paths begin [$net getWire]
  while {[$::wire_paths getNextPath $::wire_path]} {
    while {[$::wire_paths getNextShape $::wire_shape]} {
      set wire [$::wire_shape cget -shape]
      if {![$wire isVia]} {
        lappend shapes [shape [$wire getTechLayer] $wire $node]
      } else {
        set via [$wire getTechVia]
        if {$via eq "NULL"} {
          set via [$wire getVia]
        }
        foreach box [$via getBoxes] {
          lappend shapes [shape [$box getTechLayer] $box $node {*}[$wire getViaXY]]
        }
      }
      incr node
    }
  }
  if {$node == $pins || $pins == 0} {
    return 0
  }

  for {set i 0} {$i < $node} {incr i} {
    set parent($i) $i
  }
  set shapes [lsort -integer -index 1 $shapes]
  set count  [llength $shapes]
  for {set i 0} {$i < $count} {incr i} {
    lassign [lindex $shapes $i] layer xlo ylo xhi yhi first
    for {set j [expr {$i + 1}]} {$j < $count} {incr j} {
      lassign [lindex $shapes $j] other_layer other_xlo other_ylo other_xhi other_yhi second
      if {$other_xlo > $xhi} {
        break
      }
      if {$other_layer ne $layer || $other_ylo > $yhi || $other_yhi < $ylo} {
        continue
      }

      # Shapes that meet at a corner only are not connected
      set x_touch [expr {$other_xlo == $xhi || $other_xhi == $xlo}]
      set y_touch [expr {$other_ylo == $yhi || $other_yhi == $ylo}]
      if {!($x_touch && $y_touch)} {
        set parent([find_root $first]) [find_root $second]
      }
    }
  }
  set pieces 0
  for {set i 0} {$i < $node} {incr i} {
    incr pieces [expr {[find_root $i] == $i}]
  }
  return $pieces
}

# Every routed signal net is traced from its own wires and pin shapes, so an
# open that the router did not report is caught. A net without wires is left
# to check_wires, which fails it when it has two or more pins.
proc check_connectivity {} {
  set ::wire_paths [odb::dbWirePathItr]
  set ::wire_path  [odb::dbWirePath]
  set ::wire_shape [odb::dbWirePathShape]
  set traced 0
  set open   0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]
        || [$net getWire] eq "NULL"} {
      continue
    }
    incr traced
    if {[count_pieces $net] != 1} {
      incr open
      puts "open net [$net getName]"
    }
  }
  if {$traced == 0} {
    fail "no routed nets traced"
  }
  row_zero "open signal nets" $open "open nets"
}

proc check_instances {} {
  set unplaced 0
  foreach inst [[ord::get_db_block] getInsts] {
    if {[$inst getPlacementStatus] ni {PLACED FIRM LOCKED COVER}} {
      incr unplaced
    }
  }
  row_zero "unplaced instances" $unplaced "unplaced instances"
  if {[catch {check_placement} message]} {
    fail "placement check failed"
  }
}

# The router writes its report and its markers in the layout at the end of
# the same run. Both must exist and agree, so a report left from another
# run or in another format is caught.
proc check_router_drc {} {
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  set drc_count -
  if {![file exists $drc_file]} {
    fail "no router DRC report"
  } else {
    set file [open $drc_file]
    set text [read $file]
    close $file
    set drc_count [regexp -all -line {^violation type:} $text]
    if {$drc_count == 0 && [string trim $text] ne ""} {
      fail "router DRC report not readable"
      set drc_count -
    } elseif {$drc_count != 0} {
      fail "$drc_count router DRC violations"
    }
  }
  row "router DRC violations" $drc_count

  set category [[ord::get_db_block] findMarkerCategory DRC]
  if {$category eq "NULL"} {
    fail "no router DRC markers in the layout"
  } elseif {$drc_count ne "-" && [$category getMarkerCount] != $drc_count} {
    fail "[$category getMarkerCount] router DRC markers in the layout"
  }
}

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------

# Logic cells and macros, without fill, tap and end-cap cells
proc count_cells {} {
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
  row "standard cells" $cells
  row "macros" $macros
  row "cell and macro area" [format "%.1f um2" $area]
}

# ----------------------------------------------------------------------------
# Timing at both corners
# ----------------------------------------------------------------------------

# An endpoint, port or register without a constraint has no slack to report,
# so every problem that check_setup lists fails the layout
proc check_constraints {} {
  if {[llength [all_clocks]] == 0} {
    fail "no clock"
  }
  set problems [sta::check_timing_cmd 1 1 1 1 1 1 1]
  row "timing setup problems" [llength $problems]
  foreach problem $problems {
    fail [string trim [regsub {^Warning: } [lindex $problem 0] {}] " ."]
  }
}

# One path per group comes back (clock, asynchronous, ports), so the worst
# is the smallest slack among them
proc check_slack {} {
  sta::set_recovery_removal_checks_enabled 1
  foreach corner {WC BC} {
    set known [expr {$corner in [sta::scenes]}]
    if {!$known} {
      fail "no $corner corner"
    }
    foreach {check delay} {setup max hold min} {
      set worst ""
      if {$known} {
        foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] {
          set slack [get_property $path slack]
          if {$worst eq "" || $slack < $worst} {
            set worst    $slack
            set endpoint [get_full_name [get_property $path endpoint]]
          }
        }
      }
      if {$worst eq ""} {
        if {$known} {
          fail "no $check path at $corner"
        }
        puts $::report [format "%-4s %-5s slack          -" $corner $check]
        continue
      }
      puts $::report [format "%-4s %-5s slack   %8.1f ps  %s" $corner $check $worst $endpoint]
      if {$worst < 0} {
        fail "negative $check slack at $corner"
      }
    }
  }
}

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------

proc run_checks {} {
  if {![load_layout]} {
    return
  }
  check_wires
  check_connectivity
  check_instances
  check_router_drc
  count_cells
  load_parasitics
  check_constraints
  check_slack
}

if {[catch {source $::env(SCRIPTS_DIR)/load.tcl; run_checks} message]} {
  fail "check stopped: [lindex [split $message \n] 0]"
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
