# =============================================================================
# synth.tcl : gatesyn synthesis and timing reports
# =============================================================================

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------

array set opt {keep {} threads 8 paths 5 deep 2000 defines {} params {} dont_use {} stages {} ref_only 0}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    puts stderr "synth.tcl: argument '$word' is not key=value"
    exit 2
  }
  set opt($key) $value
}
foreach key {top out sdc list libs} {
  if {![info exists opt($key)] || $opt($key) eq ""} {
    puts stderr "synth.tcl: missing argument $key="
    exit 2
  }
}
file mkdir $opt(out)

proc fail {text} {
  puts stderr "synth.tcl: $text"
  exit 3
}

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------

# -f paths count from the working folder, -F paths from the list's folder
proc expand_list {path base files_var incdirs_var defines_var} {
  upvar $files_var files $incdirs_var incdirs $defines_var defines
  if {![file readable $path]} {
    fail "file list $path cannot be read"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all -line {//.*$} $text {} text
  regsub -all -line {#.*$} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f" || $word eq "-F"} {
      incr i
      set inner [lindex $words $i]
      if {$base ne ""} { set inner [file join $base $inner] }
      set inner_base [expr {$word eq "-F" ? [file dirname $inner] : ""}]
      expand_list $inner $inner_base files incdirs defines
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir eq ""} continue
        if {$base ne ""} { set dir [file join $base $dir] }
        lappend incdirs $dir
      }
    } elseif {[string match +define+* $word]} {
      foreach item [lrange [split $word +] 2 end] {
        if {$item ne ""} { lappend defines $item }
      }
    } elseif {[string index $word 0] in {- +}} {
      fail "file list $path: option $word is not handled"
    } else {
      if {$base ne ""} { set word [file join $base $word] }
      if {![file readable $word]} {
        fail "file list $path names $word, which cannot be read"
      }
      lappend files $word
    }
  }
}

set files   {}
set incdirs {}
set defines $opt(defines)
expand_list $opt(list) "" files incdirs defines

# -----------------------------------------------------------------------------
# Libraries and settings
# -----------------------------------------------------------------------------

# Standard cells first, since the first library sets the time unit (ps)
read_liberty {*}$opt(libs)
if {$opt(dont_use) ne ""} {
  set_dont_use $opt(dont_use)
}
set_thread_count $opt(threads)

set read_args [list -top $opt(top)]
foreach dir $incdirs { lappend read_args -include $dir }
foreach def $defines { lappend read_args -define $def }
foreach param $opt(params) { lappend read_args -parameter $param }
read_rtl {*}$read_args {*}$files

if {[llength $opt(keep)] > 0} {
  set_keep_hierarchy {*}$opt(keep)
}

# Registers store the value of the source, for the equivalence check.
# A combinational loop stops the run.
set_design_rules -same_polarity -no_loops
set_reset_inputs rst_ni

# Fan-out trees are built here instead of being left to placement, so the
# netlist as written can be timed on its own. Placement may rebuild them.
# pin_trees 2 extends this to nets into data pins of registers and macros,
# which are otherwise left to layout, so that no logic cell drives the input
# pins of many macros without a buffer.
set_layout_estimate -figures {hand_over 0 pin_trees 2}

read_sdc $opt(sdc)

# Path groups for kept modules, found while the hierarchy is still visible
set groups {}
if {[llength $opt(keep)] > 0} {
  foreach module $opt(keep) {
    foreach cell [get_cells -quiet -hierarchical -filter "is_hierarchical == true && ref_name == $module" *] {
      lappend groups [get_full_name $cell]/*
    }
  }
  if {[llength $groups] < [llength $opt(keep)]} {
    fail "found instances {$groups} for kept modules {$opt(keep)}"
  }
}

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

# With stages=DIR the run also writes the reference and the inner stages that
# guide the equivalence check. Neither changes the netlist.
# ref_only=1 stops after the reference, for a check of one RTL against another.
if {$opt(stages) ne "" || $opt(ref_only)} {
  write_reference -findings $opt(out)/ref.findings $opt(out)/ref.v
  if {$opt(ref_only)} {
    exit 0
  }
  synthesize -stages $opt(stages)
} else {
  synthesize
}
write_netlist $opt(out)/$opt(top).v

# Fate of each register bit of the source, for the check of kept copies
write_register_record $opt(out)/registers.txt

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

set reports $opt(out)
report_results                                      > $reports/results.txt
report_cell_usage                                   > $reports/cells.txt
report_cell_usage -flat                             > $reports/cells_flat.txt
report_memories                                     > $reports/memories.txt
report_estimate -path_count 4                       > $reports/estimate.txt
report_check_types                                  > $reports/drv.txt
report_checks -path_count $opt(paths) -format full  > $reports/paths.txt
report_checks -slack_max 0 -path_count 100000 -format end > $reports/failing.txt

proc read_text {path} {
  if {![file exists $path]} { fail "report $path was not written" }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# Worst and total negative setup slack of the mapped netlist
set wns [worst_slack -max]
set tns [total_negative_slack -max]

# Slack by the layout estimate: the least slack among the paths listed
set estimate_slack ""
foreach {- value} [regexp -all -inline {slack (-?[0-9.]+)} [read_text $reports/estimate.txt]] {
  if {$estimate_slack eq "" || $value < $estimate_slack} { set estimate_slack $value }
}
if {$estimate_slack eq ""} { fail "estimate.txt holds no path slack" }

# Failing endpoints
set failing 0
foreach line [split [read_text $reports/failing.txt] \n] {
  if {[string match "Endpoint *" $line]} { incr failing }
}

# -----------------------------------------------------------------------------
# Structural checks
# -----------------------------------------------------------------------------

set latches [llength [all_registers -level_sensitive -cells]]

# Every cell of the flat count must be a library cell
set unmapped {}
set flat_cells ""
foreach line [split [read_text $reports/cells_flat.txt] \n] {
  if {[regexp {^\s+([0-9]+)\s+([0-9.]+)\s+cells$} $line -> count area]} {
    set flat_cells $count
    set flat_area $area
  } elseif {[regexp {^\s+([0-9]+)\s+[0-9.]+\s+(\S+)$} $line -> count name]} {
    if {[llength [get_lib_cells -quiet $name]] == 0} {
      lappend unmapped "$name ($count)"
    }
  }
}
if {$flat_cells eq ""} { fail "cells_flat.txt holds no cell total" }

set macros {}
foreach cell [get_cells -quiet -filter "is_macro == true" *] {
  lappend macros [get_property [get_property $cell liberty_cell] name]
}

# -----------------------------------------------------------------------------
# Macro input nets
# -----------------------------------------------------------------------------

# One line for each net into a data or control pin of a macro: its driver,
# the kind of driver, the macros and pins that it reaches, fan-out and load.
# The check of the synthesis step reads this file.
set register_cells {}
foreach cell [all_registers -cells] {
  dict set register_cells [get_full_name $cell] 1
}

proc driver_kind {pin register_cells} {
  if {[get_property $pin is_port]} { return port }
  set cell [get_cells -of_objects $pin]
  set name [get_full_name $cell]
  if {[dict exists $register_cells $name]} { return register }
  if {[get_property $cell is_macro]} { return macro }
  if {[get_property $cell is_buffer]} { return buffer }
  if {[get_property $cell is_inverter]} { return inverter }
  if {[string match -nocase TIE* [get_property $cell ref_name]]} { return tie }
  return logic
}

set macro_nets {}
foreach cell [get_cells -quiet -filter "is_macro == true" *] {
  set cell_name [get_full_name $cell]
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin direction] ne "input" || [get_property $pin is_clock]} continue
    set net [get_nets -quiet -of_objects $pin]
    if {[llength $net] == 0} { fail "macro pin [get_full_name $pin] has no net" }
    set net_name [get_full_name $net]
    if {![dict exists $macro_nets $net_name]} {
      set drivers {}
      set iterator [$net pin_iterator]
      while {[$iterator has_next]} {
        set other [$iterator next]
        if {[$other is_driver]} { lappend drivers $other }
      }
      $iterator finish
      if {[llength $drivers] != 1} {
        fail "macro input net $net_name has [llength $drivers] drivers"
      }
      set driver [lindex $drivers 0]
      dict set macro_nets $net_name [dict create \
        driver [get_full_name $driver] \
        cell [expr {[get_property $driver is_port] ? "-" : [get_property [get_cells -of_objects $driver] ref_name]}] \
        kind [driver_kind $driver $register_cells] \
        fanout [format %.0f [get_property $net fanout]] \
        load [format %.1f [get_property $net capacitance]] \
        macros {} pins 0 names {}]
    }
    set entry [dict get $macro_nets $net_name]
    dict set entry pins [expr {[dict get $entry pins] + 1}]
    regsub {\[[0-9]+\]$} [get_name $pin] {} pin_name
    regsub {^.*/} $pin_name {} pin_name
    if {[lsearch -exact [dict get $entry names] $pin_name] < 0} {
      dict lappend entry names $pin_name
    }
    if {[lsearch -exact [dict get $entry macros] $cell_name] < 0} {
      dict lappend entry macros $cell_name
    }
    dict set macro_nets $net_name $entry
  }
}

set channel [open $reports/macro_inputs.txt w]
puts $channel [join {net driver cell kind macros pins fanout load_ff pin_names} \t]
dict for {net_name entry} $macro_nets {
  puts $channel [join [list $net_name [dict get $entry driver] [dict get $entry cell] \
    [dict get $entry kind] [llength [dict get $entry macros]] [dict get $entry pins] \
    [dict get $entry fanout] [dict get $entry load] [join [dict get $entry names] ,]] \t]
}
close $channel

# -----------------------------------------------------------------------------
# Paths by unit
# -----------------------------------------------------------------------------

# One line a path: slack, start, end, levels, data delay. Levels count the
# cells after the launching register.
proc path_lines {path} {
  set rows {}
  set start ""
  foreach line [split [read_text $path] \n] {
    if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> end slack]} {
      set levels 0
      set launch ""
      set start ""
    } elseif {[regexp {^Startpoint ([^,\s]+)} $line -> start]} {
      regsub {/CLK$} $start {} start
    } elseif {[regexp {^\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+input delay} $line -> - time]} {
      set launch $time
    } elseif {[regexp {^\s+[0-9.-]+\s+(-?[0-9.]+) [v^]\s.*\s(\S+) -> (\S+) \(} $line -> time from to]} {
      if {$launch eq ""} {
        set launch $time
      } else {
        incr levels
      }
    } elseif {[regexp {^\s+(-?[0-9.]+)\s+arrival at} $line -> arrival]} {
      if {$start eq "" || $launch eq ""} { fail "$path: path to $end has no start" }
      set delay [format %.0f [expr {$arrival - $launch}]]
      lappend rows [list [format %.0f $slack] $start $end $levels $delay]
    }
  }
  return $rows
}

# In a flattened unit each register keeps the name of its instance before a
# dot, which gives the groups
if {[llength $opt(keep)] == 0} {
  set prefixes {}
  foreach cell [all_registers -cells] {
    set name [get_full_name $cell]
    set dot [string first . $name]
    if {$dot > 0} { dict set prefixes [string range $name 0 [expr {$dot - 1}]] 1 }
  }
  foreach prefix [lsort [dict keys $prefixes]] {
    lappend groups $prefix.*
  }
}

# Worst paths into each group, and into the output ports
set unit_rows {}
foreach pattern $groups {
  set inst [string trimright $pattern "/.*"]
  set ends [get_cells -quiet $pattern]
  if {[llength $ends] == 0} continue
  set file $reports/paths_$inst.txt
  report_checks -to $ends -path_count $opt(paths) -format full > $file
  lappend unit_rows $inst [path_lines $file]
}
report_checks -to [all_outputs] -path_count $opt(paths) -format full > $reports/paths_outputs.txt
lappend unit_rows outputs [path_lines $reports/paths_outputs.txt]

# Deepest paths among the worst endpoints of the whole run. Paths to other
# endpoints are not searched, so a deep path with much slack can be missed.
report_checks -path_count $opt(deep) -format full > $reports/paths_deep.txt
set deep_all [path_lines $reports/paths_deep.txt]
if {[llength $deep_all] == 0} { fail "paths_deep.txt holds no path" }
set deep_rows [lrange [lsort -integer -decreasing -index 3 $deep_all] 0 4]

# Failing paths by family: the worst endpoint of each pair of start and end
# registers, with bit indices and cell tags taken off
set families {}
foreach line [split [read_text $reports/failing.txt] \n] {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $line -> end slack from]} continue
  regsub {/CLK$} $from {} from
  set key "[regsub -all {\[[^]]*\]|\$.*$} $from {}] [regsub -all {\[[^]]*\]|\$.*$} $end {}]"
  if {![dict exists $families $key]} { dict set families $key $end }
}
set family_file $reports/failing_paths.txt
set channel [open $family_file w]
close $channel
set family_count 0
dict for {key end} $families {
  if {[incr family_count] > 40} break
  set target [get_pins -quiet $end]
  if {[llength $target] == 0} { set target [get_ports -quiet [string trimright $end ,]] }
  if {[llength $target] == 0} { fail "failing endpoint $end cannot be found again" }
  report_checks -to $target -path_count 1 -format full >> $family_file
}
set family_rows [path_lines $family_file]
if {[llength $family_rows] != min($family_count, 40)} {
  fail "failing_paths.txt holds [llength $family_rows] paths for $family_count families"
}

# Recovery at the asynchronous resets, for information only before the
# reset tree is built
report_checks -to [all_registers -async_pins] -path_count 1 -format end > $reports/recovery.txt

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

set period [get_property [lindex [all_clocks] 0] period]
set channel [open $reports/summary.txt w]
puts $channel "top                $opt(top)"
puts $channel "period_ps          $period"
puts $channel "cells              $flat_cells"
puts $channel "area_um2           $flat_area"
puts $channel "registers          [llength [all_registers -edge_triggered -cells]]"
puts $channel "macros             [llength $macros] [lsort -unique $macros]"
puts $channel "wns_ps             [format %.1f $wns]"
puts $channel "tns_ps             [format %.1f $tns]"
puts $channel "estimate_slack_ps  $estimate_slack"
puts $channel "failing_endpoints  $failing"
puts $channel "deep_search        [llength $deep_all] endpoints"
puts $channel "latches            $latches"
puts $channel "unmapped           [llength $unmapped] $unmapped"
puts $channel "loops              0 (refused by the design rules)"
puts $channel ""

# Cells and area by kept module
set module ""
foreach line [split [read_text $reports/cells.txt] \n] {
  if {[regexp {^=== (\S+) ===} $line -> module]} {
  } elseif {$module ne "" && [regexp {^\s+([0-9]+)\s+([0-9.]+)\s+cells$} $line -> count area]} {
    puts $channel [format "module  %-28s %9d cells %12.1f um2" $module $count $area]
    set module ""
  }
}
puts $channel ""

puts $channel [format "%-10s %8s %6s %8s  %-s" group slack levels delay "start -> end"]
foreach row [path_lines $reports/paths.txt] {
  lassign $row slack start end levels delay
  puts $channel [format "%-10s %8s %6s %8s  %s -> %s" all $slack $levels $delay $start $end]
}
foreach row $family_rows {
  lassign $row slack start end levels delay
  puts $channel [format "%-10s %8s %6s %8s  %s -> %s" failing $slack $levels $delay $start $end]
}
foreach row $deep_rows {
  lassign $row slack start end levels delay
  puts $channel [format "%-10s %8s %6s %8s  %s -> %s" deepest $slack $levels $delay $start $end]
}
foreach {inst rows} $unit_rows {
  foreach row $rows {
    lassign $row slack start end levels delay
    puts $channel [format "%-10s %8s %6s %8s  %s -> %s" $inst $slack $levels $delay $start $end]
  }
}
close $channel

if {$latches > 0 || [llength $unmapped] > 0} {
  puts stderr "synth.tcl: $latches latches, [llength $unmapped] unmapped cell types"
  exit 1
}
