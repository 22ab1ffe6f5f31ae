# =============================================================================
# frp_root_port.sdc : timing constraints
# =============================================================================

# Clock, 360 MHz (times in ps for ASAP7)
set clk_period 2778
create_clock -name clk -period $clk_period [get_ports clk_i]
# Hold launches and captures on one edge, so the jitter term cancels there
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]

# Port budgets: a third of the period outside the block on each side
set in_max  [expr {$clk_period * 0.33}]
set in_min  20
set out_max [expr {$clk_period * 0.33}]
set out_min 20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

# Once the clock tree is built, the port delays count from the clock's arrival
# at one of the block's own registers. The neighbouring block's registers sit
# at the same depth of the tree, and an ideal edge would leave the inputs
# about one tree latency early for hold. Before the tree is built and where no
# register can be found (the RTL as read by synthesis) the ideal edge is used.
set reference {}
proc first_register_clock {} {
  set names {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![get_property [get_property $pin instance] is_macro]} {
      lappend names [get_full_name $pin]
    }
  }
  return [lindex [lsort $names] 0]
}
if {[catch first_register_clock first] == 0 && $first ne ""} {
  set reference [list -reference_pin [get_pins $first]]
}

set_input_delay  -max $in_max  -clock clk {*}$reference $data_inputs
set_input_delay  -min $in_min  -clock clk {*}$reference $data_inputs
set_output_delay -max $out_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $out_min -clock clk {*}$reference [all_outputs]

# The reset keeps its port delays, so every port is constrained, but it is
# not timed. It enters through the synchronizer and is released two edges
# later, and the tree behind the synchronizer is timed once it is built.
set_false_path -from [get_ports rst_ni]
