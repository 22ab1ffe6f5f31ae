# =============================================================================
# hold_repair.tcl : hold repair past the stock buffer limit
# =============================================================================

# The stock flow repairs hold after the clock tree with the default cap on
# inserted buffers (a fifth of the instances) and has no variable to raise it.
# Wide units need more. In the inbound bridge about half the short ends are
# input ports with a 20 ps minimum delay, and about two fifths are enabled
# registers whose own output returns through the enable select. Both fall
# under the hold uncertainty and margin, and the stock repair stopped with
# thousands of ends short. Hold is therefore repaired
# again here to the same margin with a higher cap. Where the stock repair
# met the margin, nothing is added.

set hold_buffer_percent 50
if { [info exists ::env(HOLD_BUFFER_PERCENT)] } {
  set hold_buffer_percent $::env(HOLD_BUFFER_PERCENT)
}

log_cmd estimate_parasitics -placement
log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $hold_buffer_percent -verbose

set result [catch { detailed_placement } message]
if { $result != 0 } {
  error "hold_repair: detailed placement failed: $message"
}
check_placement -verbose
