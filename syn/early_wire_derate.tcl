# =============================================================================
# early_wire_derate.tcl : shorter early wires for hold repair on global routes
# =============================================================================

# On the global routes the wire from one inverter to the address pins of
# several register files was estimated at 70 ps at the fast corner and came
# out of routing at 41 ps. Before global routing the early delays of data
# wires are scaled by EARLY_WIRE_DERATE, so hold repair does not count on
# wire delay that routing does not keep. After it, the hook is sourced again
# and the derate is taken off, so the written constraints are those of the
# design.

if { ![grt::have_routes] } {
  set_timing_derate -early -data -net_delay $::env(EARLY_WIRE_DERATE)
  puts "early_wire_derate: early data wire delays scaled by $::env(EARLY_WIRE_DERATE)"
} else {
  unset_timing_derate
  puts "early_wire_derate: derate taken off"
}
