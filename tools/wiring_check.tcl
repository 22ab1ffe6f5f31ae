# =============================================================================
# wiring_check.tcl : opens and loose ends of the routed metal
# =============================================================================

# Sets wiring_faults for syn/layout_report.tcl. check_wiring also finds opens
# in nets that have some wire, which the count of unrouted nets misses.

set wiring_faults [check_wiring]
