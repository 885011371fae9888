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

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {$clk_period * $input_max_pct}] $data_inputs
set_input_delay -clock clk -min [expr {$clk_period * $input_min_pct}] $data_inputs
set_output_delay -clock clk -max [expr {$clk_period * $output_max_pct}] [all_outputs]
set_output_delay -clock clk -min [expr {$clk_period * $output_min_pct}] [all_outputs]
