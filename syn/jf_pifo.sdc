# ============================================================================
# jf_pifo.sdc : 360 MHz clock and port delays
# ============================================================================

# Time unit is the picosecond of the ASAP7 libraries
set clk_period 2778

# Port delays as fractions of the period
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

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name clk_chip -period $clk_period
set_clock_latency $clk_latency [get_clocks clk]
set_clock_latency -source $clk_latency [get_clocks clk_chip]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_chip -max [expr {$clk_period * $input_max_pct}] $data_inputs
set_input_delay -clock clk_chip -min [expr {$clk_period * $input_min_pct}] $data_inputs
set_output_delay -clock clk_chip -max [expr {$clk_period * $output_max_pct}] [all_outputs]
set_output_delay -clock clk_chip -min [expr {$clk_period * $output_min_pct}] [all_outputs]
