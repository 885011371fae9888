# ============================================================================
# sta.tcl : timing of the synthesized netlist at the slow corner
# ============================================================================

set top          $::env(TOP)
set out_dir      $::env(OUT_DIR)
set platform_dir $::env(PLATFORM_DIR)
set macro_libs   $::env(MACRO_LIBS)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

read_lef $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $macro_libs {
  read_lef $platform_dir/lef/[file rootname [file tail $lib]].lef
}

# Standard cells first, so the SDC is read in their picoseconds
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122
  asap7sc7p5t_OA_RVT_SS_nldm_211120
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120
} {
  read_liberty $out_dir/lib/$name.lib
}
read_liberty $platform_dir/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
foreach lib $macro_libs {
  read_liberty $lib
}

read_verilog $::env(NETLIST)
link_design $top
read_sdc $::env(SDC)

# Before placement the reset net is one unbuffered fan-out tree, so only data
# pins are timed here and the reset is timed after layout.
set_false_path -from [get_ports rst_n]

# ----------------------------------------------------------------------------
# Fan-out buffering
# ----------------------------------------------------------------------------

# Synthesis leaves nets such as a RAM address that fans out to every macro
# bank unbuffered. The resizer buffers them by fan-out, slew and load alone,
# without placement, as a layout flow would do first.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set unbuffered_slack [sta::worst_slack_cmd max]
repair_design -pre_placement

# ----------------------------------------------------------------------------
# Endpoints and cells by unit
# ----------------------------------------------------------------------------

# Names keep the hierarchy after a flat link, e.g. u_qm/u_ram/_123_
proc unit_of {instance_name} {
  set parts [split $instance_name /]
  if {[llength $parts] < 2} {
    return top
  }
  return [lindex $parts 0]
}

set endpoints [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend endpoints [unit_of [get_full_name [get_cells -of_objects $pin]]] $pin
}

set cells  [dict create]
set macros [dict create]
set areas  [dict create]
set block [ord::get_db_block]
set dbu   [[$block getTech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set unit   [unit_of [$inst getName]]
  set master [$inst getMaster]
  if {![dict exists $cells $unit]} {
    dict set cells  $unit 0
    dict set macros $unit 0
    dict set areas  $unit 0.0
  }
  dict incr cells $unit
  if {[$master isBlock]} {
    dict incr macros $unit
  }
  dict set areas $unit [expr {[dict get $areas $unit] \
    + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set units [lsort [dict keys $cells]]

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

proc path_line {label path} {
  if {$path eq ""} {
    return [format "%-10s %10s  no constrained path" $label -]
  }
  return [format "%-10s %10.1f  %s -> %s" $label [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# A path object lives only until the next path search, so each is used at once
proc worst_path {args} {
  return [lindex [find_timing_paths -path_delay max -group_path_count 1 {*}$args] 0]
}

set lines {}
sta::redirect_file_begin $out_dir/timing.rpt
foreach unit $units {
  if {![dict exists $endpoints $unit]} {
    lappend lines [path_line $unit ""]
    continue
  }
  set pins [dict get $endpoints $unit]
  lappend lines [path_line $unit [worst_path -to $pins]]
  puts "==== $unit: worst paths ending in the unit"
  report_checks -path_delay max -to $pins -group_path_count 3 -fields {fanout cap slew} -digits 1
}
lappend lines [path_line outputs [worst_path -to [all_outputs]]]
lappend lines [path_line inputs [worst_path -from [all_inputs -no_clocks]]]
puts "==== worst endpoints of the design"
report_checks -path_delay max -group_path_count 20 -format end
puts "==== constraint check"
check_setup -verbose
sta::redirect_file_end

set total_cells  0
set total_macros 0
set total_area   0.0
foreach unit $units {
  incr total_cells  [dict get $cells $unit]
  incr total_macros [dict get $macros $unit]
  set total_area [expr {$total_area + [dict get $areas $unit]}]
}

set summary [open $out_dir/summary.rpt w]
puts $summary "Setup at SS, 0.63 V, 100 C, period 2778 ps, ideal clock, no wires"
puts $summary ""
puts $summary [format "%-10s %9s %7s %12s" unit cells macros "area um2"]
foreach unit $units {
  puts $summary [format "%-10s %9d %7d %12.1f" $unit [dict get $cells $unit] \
    [dict get $macros $unit] [dict get $areas $unit]]
}
puts $summary [format "%-10s %9d %7d %12.1f" total $total_cells $total_macros $total_area]
puts $summary ""
puts $summary [format "%-10s %10s  %s" group "slack ps" "worst path"]
foreach line $lines {
  puts $summary $line
}
puts $summary ""
puts $summary [format "Worst setup slack %.1f ps, %.1f ps before fan-out buffering" \
  [expr {[sta::worst_slack_cmd max] * 1e12}] [expr {$unbuffered_slack * 1e12}]]
puts $summary [format "Total negative slack %.1f ps" \
  [expr {[sta::total_negative_slack_cmd max] * 1e12}]]
close $summary
