# ============================================================================
# ade_cte.sdc : 480 MHz clock and port delays
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clock_period       2083
set setup_uncertainty  50
set hold_uncertainty   20

create_clock -name clk -period $clock_period [get_ports clk]

# ----------------------------------------------------------------------------
# Uncertainty
# ----------------------------------------------------------------------------

# Hold compares one clock edge with itself, so the cycle jitter in the setup
# figure does not apply. What is left is the skew that the propagated clock
# does not show before the wires are extracted, and the spread between the
# leaves of the tree that the port delays below count from.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# The block is placed beside logic on the same clock. Inputs arrive up to a
# fifth of the period late and outputs must be ready a fifth of the period
# early. The minimum delays set the hold window at the ports.
#
# The units are laid out alone with these same values, so the hold budget of
# a receiving unit must not count on more than a driving unit is held to.
# An output is only held to change no earlier than the clock edge, so every
# input must also be taken as changing from the edge on.
set input_delay_max   [expr {$clock_period * 0.20}]
set input_delay_min   0
set output_delay_max  [expr {$clock_period * 0.20}]
set output_delay_min  0

set clock_port        [get_ports clk]
set data_inputs       [lsearch -inline -all -not -exact [all_inputs] $clock_port]

# The neighbours of every port are registers on the same clock tree, so they
# launch and capture at the insertion delay of that tree, not at the clock
# port. The port delays count from the clock pin of one register of the
# design, which takes the insertion delay of the tree at each corner once
# the tree is built. A single latency cannot do this, because the tree is
# about twice as slow at the slow corner as at the fast one. Before the tree
# every clock pin is ideal and the delays count from the clock edge.
set register_clock_pins [all_registers -edge_triggered -clock_pins]
set reference_options   {}
if {[llength $register_clock_pins] > 0} {
  set reference_options [list -reference_pin [lindex $register_clock_pins 0]]
}

set_input_delay  -max $input_delay_max  -clock clk {*}$reference_options $data_inputs
set_input_delay  -min $input_delay_min  -clock clk {*}$reference_options $data_inputs
set_output_delay -max $output_delay_max -clock clk {*}$reference_options [all_outputs]
set_output_delay -min $output_delay_min -clock clk {*}$reference_options [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# A unit's rst_n is driven by the synchronizer flop of the top, and rst_n
# takes the port delays of a data input above. Synthesis and the layout steps
# up to placement see the reset as one unbuffered net of several thousand
# loads, so its recovery and removal are cut here. The layout takes this cut
# back at the clock tree step, after placement has built the reset buffers
# (pnr/reset.tcl), because the flow reads this file only once, at its start.
#
# At the top, rst_n is asynchronous to clk and reaches only the reset pins of
# the synchronizer, whose two flops take its release out of the recovery
# window, so there the cut on rst_n stays in every run and the layout takes
# back the cut on the synchronized net instead.
set_false_path -from [get_ports rst_n]

set reset_sync_net [get_nets -quiet rst_sync_n]
if {[llength $reset_sync_net] > 0} {
  set_false_path -through $reset_sync_net
}
