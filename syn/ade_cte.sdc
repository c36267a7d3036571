# ============================================================================
# ade_cte.sdc : 480 MHz clock and port delays
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clock_period      2083
set clock_uncertainty 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# The block is placed beside logic on the same clock. Inputs arrive up to a
# fifth of the period late and outputs must be ready a fifth of the period
# early. The minimum delays set the hold window at the ports.
set input_delay_max   [expr {$clock_period * 0.20}]
set input_delay_min   [expr {$clock_period * 0.05}]
set output_delay_max  [expr {$clock_period * 0.20}]
set output_delay_min  0

set clock_port        [get_ports clk]
set data_inputs       [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# The reset input is asynchronous and the synchronized reset is one unbuffered
# net until the clock tree and reset buffers are built in layout. Its recovery
# and removal are timed after placement, so both are cut here.
set_false_path -from [get_ports rst_n]
set reset_sync_net [get_nets -quiet rst_sync_n]
if {[llength $reset_sync_net] > 0} {
  set_false_path -through $reset_sync_net
}
