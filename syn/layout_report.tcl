# =============================================================================
# layout_report.tcl : routed layout figures for the layout check
# =============================================================================

# Each section starts with "== NAME" and holds "key value" lines only, so
# that syn/check_layout.py can refuse anything it does not expect

set report_path $::env(REPORTS_DIR)/6_layout_checks.rpt
set channel [open $report_path w]

set block [ord::get_db_block]

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------

set die  [$block getDieArea]
set core [$block getCoreArea]
set dbu  [$block getDbUnitsPerMicron]

set cells 0
set macros 0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST CORE_ANTENNACELL}
            || [string match -nocase *DECAP* [$master getName]]
            || [string match -nocase *FILLER* [$master getName]]
            || [string match -nocase *TAPCELL* [$master getName]]} {
    incr physical
  } else {
    incr cells
  }
}

puts $channel "== size"
puts $channel [format "die_um %.2f %.2f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $channel [format "core_um %.2f %.2f" \
  [expr {double([$core dx]) / $dbu}] [expr {double([$core dy]) / $dbu}]]
puts $channel "cells $cells"
puts $channel "macros $macros"
puts $channel "physical_cells $physical"

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# A net with two or more pins and no wire is unrouted. Only the supply nets
# are left out, so that a tie-off, scan or analog net is counted too.
set nets 0
set unrouted 0
set unrouted_names {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} continue
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {[llength $unrouted_names] < 10} { lappend unrouted_names [$net getName] }
  }
}

puts $channel "== routing"
puts $channel "routed_nets [expr {$nets - $unrouted}]"
puts $channel "unrouted_nets $unrouted"
foreach name $unrouted_names {
  puts $channel "unrouted_net $name"
}

# Wiring faults from the tools hook
if {![info exists ::env(FRP_WIRING_TCL)] || $::env(FRP_WIRING_TCL) eq ""} {
  error "layout_report: FRP_WIRING_TCL is not set"
}
source $::env(FRP_WIRING_TCL)

puts $channel "== wiring"
puts $channel "wiring_faults $wiring_faults"

# -----------------------------------------------------------------------------
# Timing by corner
# -----------------------------------------------------------------------------

# Recovery and removal at the asynchronous pins of the registers. A corner
# with no such path writes "none", which the check refuses.
set async_pins [all_registers -async_pins]

proc async_worst {kind corner pins} {
  if {[llength $pins] == 0} { return none }
  set worst ""
  foreach path [find_timing_paths -path_delay $kind -corner $corner -to $pins \
                  -group_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} { set worst $slack }
  }
  if {$worst eq ""} { return none }
  return [format %.2f $worst]
}

# Where no path is timed the worst slack is the timer's infinity, a finite
# figure, so such a corner writes "none" as well
proc timed_worst {kind corner} {
  if {[llength [find_timing_paths -path_delay $kind -corner $corner -group_path_count 1]] == 0} {
    return none
  }
  return [format %.2f [worst_slack -$kind -corner $corner]]
}

foreach corner $::env(CORNERS) {
  puts $channel "== timing $corner"
  puts $channel "setup_worst_ps [timed_worst max $corner]"
  puts $channel [format "setup_total_ps %.2f" [total_negative_slack -max -corner $corner]]
  puts $channel "hold_worst_ps [timed_worst min $corner]"
  puts $channel [format "hold_total_ps %.2f" [total_negative_slack -min -corner $corner]]
  puts $channel "recovery_worst_ps [async_worst max $corner $async_pins]"
  puts $channel "removal_worst_ps [async_worst min $corner $async_pins]"
}

close $channel

# Worst paths at each corner, for reading
set paths_path $::env(REPORTS_DIR)/6_layout_paths.rpt
foreach corner $::env(CORNERS) {
  foreach kind {max min} {
    report_checks -path_delay $kind -corner $corner -group_path_count 3 \
      -format full >> $paths_path
    if {[llength $async_pins] > 0} {
      report_checks -path_delay $kind -corner $corner -to $async_pins \
        -group_path_count 1 -format full >> $paths_path
    }
  }
}
