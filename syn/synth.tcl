# ============================================================================
# synth.tcl : Yosys synthesis onto ASAP7 at the slow corner
# ============================================================================

yosys -import

set top          $::env(TOP)
set rtl_f        $::env(RTL_F)
set out_dir      $::env(OUT_DIR)
set platform_dir $::env(PLATFORM_DIR)
set period_ps    2778

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

# RVT cells at SS, unpacked because abc reads plain liberty files
set lib_dir $out_dir/lib
file mkdir $lib_dir
set std_libs {}
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122
  asap7sc7p5t_OA_RVT_SS_nldm_211120
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120
} {
  exec gzip -dc $platform_dir/lib/NLDM/$name.lib.gz > $lib_dir/$name.lib
  lappend std_libs $lib_dir/$name.lib
}
set seq_lib $platform_dir/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
lappend std_libs $seq_lib

# Same cell exclusions as the platform's own flow
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

foreach lib $::env(MACRO_LIBS) {
  read_liberty -lib $lib
}
foreach lib $std_libs {
  read_liberty -lib $lib
}

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------

set defines {}
foreach define [concat SYNTHESIS $::env(DEFINES)] {
  lappend defines -D $define
}
read_slang --keep-hierarchy --ignore-assertions --top $top {*}$defines -f $rtl_f
hierarchy -check -top $top

# ----------------------------------------------------------------------------
# Generic synthesis, hierarchy kept for per-unit reports
# ----------------------------------------------------------------------------

# FLATTEN maps a unit's submodules together with it, as the layout flow does
# for the one unit it lays out: none keeps every module, tree flattens
# jf_tree of the main block only, units flattens each unit (every jf_ cell of
# the top, in either block) and keeps the unit boundaries
set flatten none
if {[info exists ::env(FLATTEN)] && $::env(FLATTEN) ne ""} {
  set flatten $::env(FLATTEN)
}
switch -- $flatten {
  none {}
  tree {
    yosys proc
    setattr -mod -set keep_hierarchy 1 * *\$$top.u_tree.* %d
    flatten -noscopeinfo
  }
  units {
    yosys proc
    setattr -set keep_hierarchy 1 $top/t:jf_*
    flatten -noscopeinfo
  }
  default {
    error "FLATTEN must be none, tree or units, not $flatten"
  }
}

synth -top $top -noabc
opt_clean -purge

# Flip-flops take the names of their registers, so timing reports read
yosys rename -wire -suffix _reg {t:$_*DFF*}

# ----------------------------------------------------------------------------
# Technology mapping
# ----------------------------------------------------------------------------

dfflibmap -liberty $seq_lib {*}$dont_use
opt
set abc_libs {}
foreach lib $std_libs {
  lappend abc_libs -liberty $lib
}
# The platform flow's delay script, which also buffers high fan-out nets
set constraints $out_dir/abc.constr
set file [open $constraints w]
puts $file "set_driving_cell BUFx2_ASAP7_75t_R"
puts $file "set_load 3.898"
close $file
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script -constr $constraints -D $period_ps \
  {*}$abc_libs {*}$dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# ----------------------------------------------------------------------------
# Reports and netlist
# ----------------------------------------------------------------------------

set stat_libs {}
foreach lib [concat $std_libs $::env(MACRO_LIBS)] {
  lappend stat_libs -liberty $lib
}
tee -q -o $out_dir/cells.rpt stat {*}$stat_libs
check -assert
write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v
