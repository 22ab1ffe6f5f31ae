# =============================================================================
# frp_root_port.sdc : timing constraints
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

# 360 MHz, times in ps for ASAP7
set clk_period   2778
set tree_latency 150

create_clock -name clk -period $clk_period [get_ports clk_i]

# The registers outside the block, which launch its inputs and capture its
# outputs, see their clock tree_latency after the edge at clk_i. The latency
# is a source latency because a network latency of a virtual clock is dropped
# once the tree is built. The block's own registers are given the same
# latency while the clock is ideal, and the built tree replaces it.
create_clock -name clk_io -period $clk_period
set_clock_latency -source $tree_latency [get_clocks clk_io]
set_clock_latency $tree_latency [get_clocks clk]

# Jitter and on-chip variation, for setup and hold alike
set_clock_uncertainty 50 [get_clocks {clk clk_io}]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# A third of the period outside the block on each side
set in_max  [expr {$clk_period * 0.33}]
set in_min  20
set out_max [expr {$clk_period * 0.33}]
set out_min 20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

set_input_delay  -max $in_max  -clock clk_io $data_inputs
set_input_delay  -min $in_min  -clock clk_io $data_inputs
set_output_delay -max $out_max -clock clk_io [all_outputs]
set_output_delay -min $out_min -clock clk_io [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# Where rst_ni enters the synchronizer (the whole design) it is asynchronous
# and only the synchronizer's own registers see it, so it is not timed. In a
# unit rst_ni is the synchronized reset from a register of the top, and its
# release is timed by recovery and removal against the port delays above.
if {[llength [get_cells -quiet u_rst_sync]] > 0} {
  set_false_path -from [get_ports rst_ni]
}
