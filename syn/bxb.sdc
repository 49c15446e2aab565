# ============================================================================
# bxb.sdc : core clock and port timing
# ============================================================================

# ----------------------------------------------------------------------------
# Clock (times in ps, the unit of the ASAP7 libraries)
# ----------------------------------------------------------------------------
set clock_period 2500
set clock_port   [get_ports clk]

create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# The neighbours are clocked from the same tree, so the earliest input
# arrival includes about the insertion delay of this block's clock tree.
set input_max  [expr {0.30 * $clock_period}]
set input_min  [expr {0.15 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min 0

set reset_ports [get_ports -quiet rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

if {[llength $data_inputs] > 0} {
  set_input_delay -max $input_max -clock clk $data_inputs
  set_input_delay -min $input_min -clock clk $data_inputs
}
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The reset is asynchronous and enters through the reset synchronizer
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
