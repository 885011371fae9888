# ============================================================================
# jf_pifo.sdc : 360 MHz clock and port delays
# ============================================================================

# Time unit is the picosecond of the ASAP7 libraries
set clk_period 2778

# Budget of the block's own ports, as fractions of the period
set input_max_pct  0.30
set input_min_pct  0.05
set output_max_pct 0.30
set output_min_pct 0.05

# ----------------------------------------------------------------------------
# Clock at the neighbouring registers
# ----------------------------------------------------------------------------

# A unit laid out alone gets its own clock tree, while the registers that
# drive its inputs and take its outputs hang on the chip's tree. Port delays
# are therefore given against a virtual clock whose source latency is the
# insertion delay that the chip's tree is expected to have at those registers,
# about that of the unit's own tree. JF_CLOCK_LATENCY (ps) comes from
# syn/config.mk by build: 850 at full size, inside the 730 to 1,040 ps that
# the full-size jf_rank tree reached. The real clock carries the same figure as
# ideal network latency, which the flow replaces by the propagated tree after
# clock tree synthesis, so ports and registers agree before it too.
set clk_latency 0
if {[info exists ::env(JF_CLOCK_LATENCY)]} {
  set clk_latency $::env(JF_CLOCK_LATENCY)
}

# One SDC serves both corners and a latency cannot follow the corner, so the
# slow-corner figure is kept for setup. Every hold check is moved to the
# fast-corner figure (JF_CLOCK_LATENCY_FAST) instead: input minimum delays
# are lowered and output minimum delays raised by the difference.
set hold_shift 0
if {[info exists ::env(JF_CLOCK_LATENCY_FAST)]} {
  set hold_shift [expr {$clk_latency - $::env(JF_CLOCK_LATENCY_FAST)}]
}

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name clk_chip -period $clk_period
set_clock_latency $clk_latency [get_clocks clk]
set_clock_latency -source $clk_latency [get_clocks clk_chip]

# ----------------------------------------------------------------------------
# Boundary times of the nets between units
# ----------------------------------------------------------------------------

# A net between two units is due at the boundary s ps after the clock edge.
# The driving unit gets an output delay of the period less s and the
# receiving unit an input delay of s, so the two sides of a crossing add up
# to one period and a feed-through keeps what lies between its two nets.
# Ports are named after their nets, except the three below. A net not listed
# is due at 30 % of the period.
set port_net {
  tree_sp_mode   regs_sp_mode
  qm_tick_e0     qm_time_e0
  tree_first_key tree_first_entry
}
set boundary_default [expr {round($clk_period * 0.30)}]

# Figures are OpenSTA at WC with an ideal clock and zero port delays, after
# pre-placement buffering, on the flow's synthesis of each unit at the small
# size and on the units of the full-size make synth netlist, both of commit
# 403bd4e. Where two figures are given, the second is that of full size. Each
# crossing's left-over is shared evenly among the units that its path passes,
# which leaves every unit at least 229 ps at the small size and 71 ps at full
# size. A second boundary time applies at full size.
set full_size [expr {[info exists ::env(PNR_SIZE)] && $::env(PNR_SIZE) eq "full"}]
set boundary {}
proc boundary_time {net small {full ""}} {
  if {$::full_size && $full ne ""} {
    set small $full
  }
  dict set ::boundary $net $small
}

# Clamp outcomes on the op bus. jf_rank window registers 160 ps
# (rank_sp_rh_q), jf_aft clamp 1,082/930 ps, jf_tree level-2 compare
# 844/1,015 ps (tree_op_push_clamp). The refill clamp from the next word is
# 99/471 ps in jf_qm, 1,075/1,089 ps in jf_aft and 744/989 ps in jf_tree.
boundary_time rank_sp_rh_q         390
boundary_time rank_sp_rb_q         460
boundary_time rank_high_q          525
boundary_time rank_base_q          550
boundary_time regs_policy          530
boundary_time qm_la_next           415  550
boundary_time tree_op_push_clamp   1705 1560
boundary_time tree_op_refill_clamp 1830 1710
boundary_time tree_op_clamp        1945
boundary_time tree_op_entry        1945

# Rest of the op bus. jf_deq grant 89 ps, jf_qm disable 141 ps at full size,
# jf_aft 362 to 535 ps to the op kind and refill flag, jf_tree 726/1,351 ps
# (tree_op_kind)
boundary_time deq_grant            390
boundary_time qm_disable_queue_e4  833  480
boundary_time tree_op_ready        445
boundary_time tree_op_kind         1680 1345
boundary_time tree_op_refill       1715
boundary_time tree_op_push_key     1210
boundary_time tree_op_refill_key   1375

# Candidate select to the read address of jf_qm. jf_tree root 897/972 ps
# (tree_second_entry), jf_aft select 88/57 ps, jf_qm address 498/326 ps
# (aft_la_index).
boundary_time tree_second_entry    1375
boundary_time aft_la_index         1945
boundary_time aft_la_valid         1945

# Entering rank and its return through jf_rank. jf_aft 359/127 ps
# (aft_enter_wkey), jf_rank 1,588/2,118 ps to its window and 311/323 ps from
# the head flag of jf_qm to rank_wkey_e4, which jf_qm passes on in 21 ps.
boundary_time aft_enter_wkey       610  395
boundary_time rank_wkey_e4         1535
boundary_time qm_cmt_link_next     1945

# Pop payload, through jf_aft in 21 ps to the credit compare of jf_deq
# (1,017/836 ps), and the popped entry of jf_tree (1,005 ps at full size)
boundary_time aft_pop_payload      1310
boundary_time tree_pop_entry       833  1945

# Nets whose driving side is the longer: jf_aft pop outcomes 724 to
# 1,355 ps, jf_qm commit and status 589 to 1,024 ps, each into registers or
# short logic beyond
foreach net {
  aft_clamp_valid aft_dec_deq aft_dec_last aft_dec_stale aft_pop_valid
  aft_stale_valid qm_cmt_enq qm_commit_e4 qm_drop_valid qm_qop_commit_status
  qm_qop_rdata qm_status_code
} {
  boundary_time $net 1945
}
boundary_time qm_flush_count       1945 833
boundary_time qm_flush_valid       1945 833

# Moved after the small layouts of commits ec1a139 and b5f70d7, which gave
# jf_aft 1,797 ps to tree_op_refill_clamp[0] against 1,790 and 837 ps to
# aft_dec_valid against 833. Timed again on the same layouts, jf_tree keeps
# +204 ps from tree_op_refill_clamp and jf_qm +1,038 ps from aft_dec_valid.
boundary_time aft_dec_valid        900  833

# Outputs that no unit reads keep the block's budget
set unread {
  aft_dbg_inflight aft_pop_index qm_dbg_queued qm_qop_commit_queue
  qm_qop_commit_wdata qm_qop_commit_write rank_base_w rank_high_w
  rank_sp_rb rank_sp_rh rcl_dbg_held
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# Block ports (and every port of a whole-block run) keep the block's budget.
# The reset is asynchronous but keeps it too, so that no port is left
# unconstrained and the layout times its recovery and removal checks.
# Nets between units take their boundary time for the maximum. For the
# minimum, both sides are given 0, so the driver need only launch after the
# edge and the receiver holds against an arrival at the edge.
proc port_kind {port} {
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  if {[dict exists $::port_net $name]} {
    set name [dict get $::port_net $name]
  }
  if {[regexp {^(s_|m_|mac_|time_|rst_n$)} $name] || $name in $::unread} {
    return block
  }
  if {[dict exists $::boundary $name]} {
    return [dict get $::boundary $name]
  }
  return $::boundary_default
}

set inputs  [dict create]
set outputs [dict create]
foreach port [all_inputs -no_clocks] {
  dict lappend inputs [port_kind $port] $port
}
foreach port [all_outputs] {
  dict lappend outputs [port_kind $port] $port
}

dict for {kind ports} $inputs {
  if {$kind eq "block"} {
    set max [expr {$clk_period * $input_max_pct}]
    set min [expr {$clk_period * $input_min_pct}]
  } else {
    set max $kind
    set min 0
  }
  set_input_delay -clock clk_chip -max $max $ports
  set_input_delay -clock clk_chip -min [expr {$min - $hold_shift}] $ports
}

dict for {kind ports} $outputs {
  if {$kind eq "block"} {
    set max [expr {$clk_period * $output_max_pct}]
    set min [expr {$clk_period * $output_min_pct}]
  } else {
    set max [expr {$clk_period - $kind}]
    set min 0
  }
  set_output_delay -clock clk_chip -max $max $ports
  set_output_delay -clock clk_chip -min [expr {$min + $hold_shift}] $ports
}
