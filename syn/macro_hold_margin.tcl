# =============================================================================
# macro_hold_margin.tcl : wider hold aim at register-file pins on global routes
# =============================================================================

# A register drives the address pins of several register files through one
# inverter. Once routed, that wire was about 30 ps faster at the fast corner
# than on the global routes, and the register-file clock came about 20 ps
# later against the launching register, so a pin that hold repair took for
# met by 46 ps missed by 1.7 ps after routing. Before global routing, the
# hold uncertainty at the register-file clock pins is raised to
# MACRO_HOLD_UNCERTAINTY for the repair. After it, the hook is sourced again
# and the pins go back to the uncertainty of their clock, so the written
# constraints are those of the design.

set macro_clock_pins [get_pins -quiet {*/wclk */rclk}]

if { [llength $macro_clock_pins] == 0 } {
  error "macro_hold_margin: no register-file clock pins found"
}

if { ![grt::have_routes] } {
  set_clock_uncertainty -hold $::env(MACRO_HOLD_UNCERTAINTY) $macro_clock_pins
  puts "macro_hold_margin: hold uncertainty $::env(MACRO_HOLD_UNCERTAINTY) at\
    [llength $macro_clock_pins] register-file clock pins"
} else {
  unset_clock_uncertainty -hold $macro_clock_pins
  puts "macro_hold_margin: register-file clock pins back to the clock's\
    uncertainty"
}
