# =============================================================================
# wiring_check.tcl : opens and loose ends of the routed metal
# =============================================================================

# Sourced by syn/layout_report.tcl. laypnr's check_wiring follows the metal of
# every net and counts opens, dead ends, rings and joints, which a count of
# nets without wire does not see.

set wiring_faults [check_wiring]
