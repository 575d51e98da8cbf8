set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set paths_per_unit 5

# READ AND LINK
foreach lib [concat $::env(SYNTH_STDCELL_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist/$top.v

set units {}
set units_file [open $out/units.txt]
foreach line [split [string trim [read $units_file]] "\n"] {
  if {![regexp {^(\w+) (\w+)$} $line -> instance module]} {
    error "units.txt: cannot parse '$line'"
  }
  lappend units $instance
  read_verilog $out/netlist/$instance.v
}
close $units_file
link_design $top
read_sdc syn/constraints.sdc

# The reset net has no buffer tree before placement, so its recovery paths
# are left to the layout flow.
set_false_path -from [get_ports rst_ni]

# CELL COUNTS
set counts [dict create]
foreach unit [concat [list $top] $units] {
  set counts_file [open $out/counts/$unit.txt]
  set line [string trim [read $counts_file]]
  close $counts_file
  if {![regexp {^(\w+) cells (\d+) flops (\d+) macros (\d+)$} $line -> name cells flops macros]
      || $name ne $unit} {
    error "counts/$unit.txt: cannot parse '$line'"
  }
  dict set counts $unit [list $cells $flops $macros]
}

# A unit netlist that did not link leaves an empty instance.
foreach unit $units {
  if {[llength [get_cells $unit/*]] == 0} {
    error "$unit has no cells after linking"
  }
}

proc owner {pin_name} {
  global top
  set levels [llength [split $pin_name /]]
  if {$levels > 2} {
    return [lindex [split $pin_name /] 0]
  } elseif {$levels == 2} {
    return $top
  }
  return ports
}

# Units that a path passes, in order
proc path_units {path} {
  set passed {}
  foreach point [get_property $path points] {
    set unit [owner [get_full_name [get_property $point pin]]]
    if {[lindex $passed end] ne $unit} {
      lappend passed $unit
    }
  }
  return [join $passed >]
}

proc path_row {path} {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set depth [expr {([llength [get_property $path points]] - 2) / 2}]
  return [list [get_property $path slack] $depth $start $end [path_units $path]]
}

# SLACK PER END POINT
# An end point belongs to the unit of its cell, and output ports to "ports".
set wns [dict create]
set tns [dict create]
set failing [dict create]
set ends [dict create]
foreach group [concat [list design $top ports] $units] {
  dict set wns $group inf
  dict set tns $group 0.0
  dict set failing $group 0
  dict set ends $group {}
}
foreach pin [sta::endpoints] {
  set slack [get_property $pin slack_max]
  if {![string is double -strict $slack] || $slack > 1e20} {
    continue
  }
  set name [get_full_name $pin]
  set group [owner $name]
  dict lappend ends $group [list $slack $pin]
  foreach key [list design $group] {
    if {$slack < [dict get $wns $key]} {
      dict set wns $key $slack
    }
    if {$slack < 0} {
      dict set tns $key [expr {[dict get $tns $key] + $slack}]
      dict incr failing $key
    }
  }
}

report_tns > $out/tns.txt
report_wns > $out/wns.txt
report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 0 \
  > $out/worst_paths.txt

# WORST PATHS PER UNIT
set report [open $out/unit_paths.txt w]
puts $report [format "%-14s %10s %6s  %s -> %s (%s)" unit slack_ps depth start end units]
foreach group [concat [list $top ports] $units] {
  set worst [lrange [lsort -real -index 0 [dict get $ends $group]] 0 [expr {$paths_per_unit - 1}]]
  foreach entry $worst {
    set path [lindex [find_timing_paths -path_delay max -to [lindex $entry 1]] 0]
    lassign [path_row $path] slack depth start end via
    puts $report [format "%-14s %10.1f %6d  %s -> %s (%s)" $group $slack $depth $start $end $via]
  }
}
close $report

# CROSS-UNIT PATHS
# Paths launched by a flop or macro that pass a unit boundary and end on a
# flop or macro, with the worst such path for every end point.
set boundary_pins {}
foreach unit $units {
  set boundary_pins [concat $boundary_pins [get_pins $unit/*]]
}
set launch [concat [all_registers -clock_pins] \
              [get_pins -of_objects [get_cells -hierarchical -filter "is_macro"] -filter "is_register_clock"]]
set cross_wns inf
set cross_tns 0.0
set cross_failing 0
set cross_rows {}
set cross_paths {}
if {[llength $boundary_pins] > 0} {
  set cross_paths [find_timing_paths -path_delay max -from $launch -through $boundary_pins \
                     -endpoint_path_count 1 -group_path_count 1000000 -sort_by_slack]
}
foreach path $cross_paths {
  set row [path_row $path]
  lassign $row slack depth start end via
  if {[owner $end] eq "ports"} {
    continue
  }
  if {$slack < $cross_wns} {
    set cross_wns $slack
  }
  if {$slack < 0} {
    set cross_tns [expr {$cross_tns + $slack}]
    incr cross_failing
  }
  if {[llength $cross_rows] < 20} {
    lappend cross_rows $row
  }
}
set report [open $out/cross_paths.txt w]
puts $report [format "%10s %6s  %s -> %s (%s)" slack_ps depth start end units]
foreach row $cross_rows {
  puts $report [format "%10.1f %6d  %s -> %s (%s)" {*}$row]
}
close $report

# PORT TO PORT PATHS
# Any combinational path from a data input to an output fails the run.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set port_paths [find_timing_paths -path_delay max -from $data_inputs -to [all_outputs] \
                  -endpoint_path_count 1 -group_path_count 100000]
set report [open $out/port_paths.txt w]
puts $report [format "%10s %6s  %s -> %s (%s)" slack_ps depth start end units]
foreach path $port_paths {
  puts $report [format "%10.1f %6d  %s -> %s (%s)" {*}[path_row $path]]
}
close $report
report_checks -path_delay max -from $data_inputs -to [all_outputs] -group_path_count 5 \
  -digits 0 > $out/port_paths_detail.txt

# SUMMARY
proc slack_text {value} {
  if {$value eq "inf"} {
    return "none"
  }
  return [format "%.1f" $value]
}
set summary [open $out/summary.txt w]
puts $summary [format "%-14s %10s %12s %8s %9s %8s %7s" \
                 group wns_ps tns_ps failing cells flops macros]
set total [list 0 0 0]
dict for {group entry} $counts {
  set total [lmap sum $total count $entry {expr {$sum + $count}}]
}
dict set counts design $total
foreach group [concat [list design $top ports] $units] {
  if {[dict exists $counts $group]} {
    lassign [dict get $counts $group] cells flops macros
  } else {
    lassign {- - -} cells flops macros
  }
  puts $summary [format "%-14s %10s %12.1f %8d %9s %8s %7s" $group \
                   [slack_text [dict get $wns $group]] [dict get $tns $group] \
                   [dict get $failing $group] $cells $flops $macros]
}
puts $summary [format "%-14s %10s %12.1f %8d %9s %8s %7s" cross [slack_text $cross_wns] \
                 $cross_tns $cross_failing - - -]
puts $summary "port_to_port_paths [llength $port_paths]"

set result pass
if {[dict get $wns design] ne "inf" && [dict get $wns design] < 0} {
  puts $summary "negative slack"
  set result fail
}
# Only the outputs of the whole fetch unit must leave flops. A unit run alone
# keeps its combinational port paths, which its port budgets time.
if {[llength $port_paths] > 0 && $top eq "cfe_ifu_top"} {
  puts $summary "combinational path from an input to an output"
  set result fail
}
puts $summary "result $result"
close $summary
