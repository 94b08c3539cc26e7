array set arg $argv
set out $arg(-out)

# file list, as the simulators read it
proc read_file_list {path} {
  set dir [file dirname [file normalize $path]]
  set handle [open $path r]
  set lines [split [read $handle] \n]
  close $handle
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string match //* $line] || [string match #* $line]} {
      continue
    }
    if {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
      foreach name [split [string trimright $dirs +] +] {
        lappend ::include_dirs [file join $dir $name]
      }
    } elseif {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      read_file_list [file join $dir $nested]
    } elseif {[string match -* $line] || [string match +* $line]} {
      error "file list $path: option not understood: $line"
    } else {
      lappend ::sources [file join $dir $line]
    }
  }
}

set sources {}
set include_dirs {}
read_file_list $arg(-list)

# libraries and sources
read_liberty -dont_use $arg(-dont_use) $arg(-libs)
set read_options {}
foreach dir $include_dirs {
  lappend read_options -include $dir
}
read_rtl -top $arg(-top) {*}$read_options $sources

# Every module is kept and logic is still optimised across the borders, so area and paths can be
# split by unit. Keeping modules by name instead cost about 6% of area in trials on the small build.
set_keep_hierarchy -all -across
set_design_rules -same_polarity
set_reset_inputs $arg(-reset)
set_thread_count $arg(-threads)

read_sdc $arg(-sdc)
link_design

# unit instances, taken before the netlist is flattened for queries
set unit_of {}
foreach module $arg(-units) {
  set cells [get_cells -filter "ref_name == $module" *]
  if {[llength $cells] != 1} {
    error "unit $module has [llength $cells] instances under $arg(-top), expected one"
  }
  dict set unit_of [get_full_name [lindex $cells 0]] $module
}

synthesize -effort $arg(-effort)

write_netlist $out/$arg(-top).v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate > $out/estimate.txt
report_checks -path_count 1 > $out/worst_path.txt
report_checks -group_path_count 200 -format end > $out/worst_ends.txt
report_checks -group_path_count 100000 -format end -slack_max 300 > $out/ends_under_300.txt
report_check_types > $out/design_rules.txt
report_self_check > $out/self_check.txt

# cell usage rolled up over the kept modules
proc base_name {module} {
  regsub {\$[0-9]+$} $module {} module
  regsub {__[0-9a-f]{6,}$} $module {} module
  return $module
}

proc read_cell_usage {path} {
  set handle [open $path r]
  set lines [split [read $handle] \n]
  close $handle
  set modules {}
  set module ""
  set in_subs 0
  foreach line $lines {
    if {[regexp {^=== (.+) ===$} $line -> name]} {
      set module $name
      set in_subs 0
      dict set modules $module [dict create cells 0 area 0.0 subs {} macros 0]
    } elseif {$module eq ""} {
      continue
    } elseif {[regexp {^\s+([0-9]+)\s+([0-9.]+) cells$} $line -> count area]} {
      dict set modules $module cells $count
      dict set modules $module area $area
    } elseif {[regexp {^\s+[0-9]+\s+- submodules$} $line]} {
      set in_subs 1
    } elseif {$in_subs && [regexp {^\s+([0-9]+)\s+-\s+(\S+)$} $line -> count name]} {
      dict set modules $module subs [concat [dict get $modules $module subs] [list $name $count]]
    } elseif {[regexp {^\s+([0-9]+)\s+[0-9.]+\s+(fake\S+)$} $line -> count name]} {
      dict set modules $module macros [expr {[dict get $modules $module macros] + $count}]
    }
  }
  return $modules
}

proc rolled_up {modules module} {
  if {![dict exists $modules $module]} {
    error "cell usage has no module $module"
  }
  set cells [dict get $modules $module cells]
  set area [dict get $modules $module area]
  set macros [dict get $modules $module macros]
  foreach {sub count} [dict get $modules $module subs] {
    lassign [rolled_up $modules $sub] sub_cells sub_area sub_macros
    incr cells [expr {$count * $sub_cells}]
    set area [expr {$area + $count * $sub_area}]
    incr macros [expr {$count * $sub_macros}]
  }
  return [list $cells $area $macros]
}

# library blocks below a module; a block inside another block counts with the outer one
proc add_blocks {modules module factor blocks totals_var} {
  upvar $totals_var totals
  foreach {sub count} [dict get $modules $module subs] {
    set base [base_name $sub]
    if {$base in $blocks} {
      lassign [rolled_up $modules $sub] cells area
      set weight [expr {$factor * $count}]
      if {![dict exists $totals $base]} {
        dict set totals $base [dict create instances 0 cells 0 area 0.0]
      }
      set entry [dict get $totals $base]
      dict incr entry instances $weight
      dict incr entry cells [expr {$weight * $cells}]
      dict set entry area [expr {[dict get $entry area] + $weight * $area}]
      dict set totals $base $entry
    } else {
      add_blocks $modules $sub [expr {$factor * $count}] $blocks totals
    }
  }
}

set modules [read_cell_usage $out/cells.txt]
lassign [rolled_up $modules $arg(-top)] top_cells top_area top_macros
set whole [dict get $modules "design hierarchy"]
if {$top_cells != [dict get $whole cells] || abs($top_area - [dict get $whole area]) > 0.5} {
  error "modules add up to $top_cells cells and $top_area um2, the whole design has [dict get $whole cells] and [dict get $whole area]"
}

set summary [open $out/summary.txt w]
puts $summary "synthesis of $arg(-top) at the slow corner"
puts $summary [format "total: %d cells (%d macros), area %.1f um2" $top_cells $top_macros $top_area]
puts $summary ""
puts $summary [format "%-12s %-10s %10s %7s %12s" unit instance cells macros "area um2"]
set top_subs [dict get $modules $arg(-top) subs]
foreach {instance unit} $unit_of {
  set variant ""
  foreach {sub count} $top_subs {
    if {[base_name $sub] eq $unit} {
      set variant $sub
    }
  }
  if {$variant eq ""} {
    error "cell usage has no unit $unit under $arg(-top)"
  }
  lassign [rolled_up $modules $variant] cells area macros
  puts $summary [format "%-12s %-10s %10d %7d %12.1f" $unit $instance $cells $macros $area]
  set totals {}
  add_blocks $modules $variant 1 $arg(-blocks) totals
  foreach block [lsort [dict keys $totals]] {
    puts $summary [format "  %-20s x%-5d %10d %7s %12.1f" $block [dict get $totals $block instances] \
        [dict get $totals $block cells] "" [dict get $totals $block area]]
  }
}
set unit_cells 0
set unit_area 0.0
foreach {instance unit} $unit_of {
  foreach {sub count} $top_subs {
    if {[base_name $sub] eq $unit} {
      lassign [rolled_up $modules $sub] cells area
      incr unit_cells $cells
      set unit_area [expr {$unit_area + $area}]
    }
  }
}
puts $summary [format "%-12s %-10s %10d %7s %12.1f" "top glue" "" [expr {$top_cells - $unit_cells}] "" \
    [expr {$top_area - $unit_area}]]

# setup slack at every endpoint, grouped by unit
set endpoints {}
foreach pin [all_registers -data_pins] {
  lappend endpoints $pin
}
foreach macro [get_cells -quiet -filter {is_macro == 1} *] {
  foreach pin [get_pins -quiet -of_objects $macro -filter {direction == input}] {
    if {![get_property $pin is_register_clock]} {
      lappend endpoints $pin
    }
  }
}
foreach port [all_outputs] {
  lappend endpoints $port
}
if {[llength $endpoints] == 0} {
  error "no timing endpoints found"
}
set groups [concat [dict keys $unit_of] top]
foreach group $groups {
  dict set worst $group [list 1e30 ""]
  dict set failing $group 0
  dict set timed $group 0
}
foreach pin $endpoints {
  set name [get_full_name $pin]
  set group top
  if {[regexp {^([^/]+)/} $name -> head] && [dict exists $unit_of $head]} {
    set group $head
  }
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  dict incr timed $group
  if {$slack < 0} {
    dict incr failing $group
  }
  if {$slack < [lindex [dict get $worst $group] 0]} {
    dict set worst $group [list $slack $pin]
  }
}

set worst_slack [worst_slack -max]
puts $summary ""
puts $summary [format "worst setup slack: %.1f ps, total negative slack %.1f ps" $worst_slack [total_negative_slack -max]]
puts $summary "(ideal clock, wires by fan-out, before layout repair)"
puts $summary ""
puts $summary [format "%-10s %9s %8s %8s  %s" group slack failing timed "start -> end"]
foreach group $groups {
  lassign [dict get $worst $group] slack pin
  if {$pin eq ""} {
    puts $summary [format "%-10s %9s %8d %8d" $group none 0 [dict get $timed $group]]
    continue
  }
  report_checks -to $pin -path_count 1 > $out/path_$group.txt
  set handle [open $out/path_$group.txt r]
  set report [read $handle]
  close $handle
  set start ?
  regexp {Startpoint ([^,[:space:]]+)} $report -> start
  regsub {/(CLK|CK|clk|rclk|wclk)$} $start {} start
  set end [get_full_name $pin]
  puts $summary [format "%-10s %9.1f %8d %8d  %s -> %s" $group $slack [dict get $failing $group] \
      [dict get $timed $group] $start $end]
}
puts $summary ""
puts $summary "hold: not timed by synthesis, checked after layout"
close $summary
