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

# Figures are OpenSTA at WC with an ideal clock and zero port delays, on the
# flow's synthesis of each unit at PNR_SIZE=small (commit 403bd4e) after
# pre-placement buffering. Each crossing's left-over is shared evenly among
# the units that a path passes, which leaves every unit at least 229 ps.
set boundary {}

# Clamp outcomes on the op bus. jf_rank window registers 160 ps
# (rank_sp_rh_q), jf_aft clamp 1,082 ps, jf_tree level-2 compare 844 ps
# (tree_op_push_clamp). The refill clamp from the next word is 99 ps in
# jf_qm, 1,075 ps in jf_aft and 744 ps in jf_tree.
dict set boundary rank_sp_rh_q         390
dict set boundary rank_sp_rb_q         460
dict set boundary rank_high_q          525
dict set boundary rank_base_q          550
dict set boundary regs_policy          530
dict set boundary qm_la_next           415
dict set boundary tree_op_push_clamp   1705
dict set boundary tree_op_refill_clamp 1790
dict set boundary tree_op_clamp        1945
dict set boundary tree_op_entry        1945

# Rest of the op bus. jf_deq grant 89 ps, jf_aft 362 to 415 ps to the op
# kind and refill flag, jf_tree 726 ps (tree_op_kind)
dict set boundary deq_grant            390
dict set boundary tree_op_ready        445
dict set boundary tree_op_kind         1680
dict set boundary tree_op_refill       1715
dict set boundary tree_op_push_key     1210
dict set boundary tree_op_refill_key   1375

# Candidate select to the read address of jf_qm. jf_tree root 897 ps
# (tree_second_entry), jf_aft select 88 ps, jf_qm address 498 ps
# (aft_la_index).
dict set boundary tree_second_entry    1375
dict set boundary aft_la_index         1945
dict set boundary aft_la_valid         1945

# Entering rank and its return through jf_rank. jf_aft 359 ps
# (aft_enter_wkey), jf_rank 1,588 ps to its window and 311 ps from the head
# flag of jf_qm to rank_wkey_e4, which jf_qm passes on in 21 ps.
dict set boundary aft_enter_wkey       610
dict set boundary rank_wkey_e4         1535
dict set boundary qm_cmt_link_next     1945

# Pop payload, through jf_aft in 21 ps to the credit compare of jf_deq
# (1,017 ps)
dict set boundary aft_pop_payload      1310

# Nets whose driving side is the longer: jf_aft pop outcomes 724 to
# 1,355 ps, jf_qm commit and status 589 to 1,024 ps, each into registers or
# short logic beyond
foreach net {
  aft_clamp_valid aft_dec_deq aft_dec_last aft_dec_stale aft_pop_valid
  aft_stale_valid qm_cmt_enq qm_commit_e4 qm_drop_valid qm_flush_count
  qm_flush_valid qm_qop_commit_status qm_qop_rdata qm_status_code
} {
  dict set boundary $net 1945
}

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
