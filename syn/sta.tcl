set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set paths_per_unit 10

foreach lib [concat $::env(SYNTH_STDCELL_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $top
read_sdc syn/constraints.sdc

# The reset net has no buffer tree before placement, so its recovery paths
# are left to the layout flow.
set_false_path -from [get_ports rst_ni]

report_tns > $out/tns.txt
report_wns > $out/wns.txt
report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 0 \
  > $out/worst_paths.txt

# WORST PATHS PER UNIT
# A path belongs to the unit of its end point. Cells of the top itself and
# the top-level output ports are listed apart.
set unit_paths [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 500000 \
                -endpoint_path_count 1 -sort_by_slack] {
  set end_pin [get_full_name [get_property $path endpoint]]
  set start_pin [get_full_name [get_property $path startpoint]]
  set levels [split $end_pin /]
  if {[llength $levels] > 2} {
    set unit [lindex $levels 0]
  } elseif {[llength $levels] == 2} {
    set unit $top
  } else {
    set unit ports
  }
  if {[dict exists $unit_paths $unit] && [llength [dict get $unit_paths $unit]] >= $paths_per_unit} {
    continue
  }
  set depth [expr {([llength [get_property $path points]] - 2) / 2}]
  dict lappend unit_paths $unit [list [get_property $path slack] $depth $start_pin $end_pin]
}

set report [open $out/unit_paths.txt w]
puts $report [format "%-14s %10s %6s  %s -> %s" unit slack_ps depth start end]
foreach unit [lsort [dict keys $unit_paths]] {
  foreach entry [dict get $unit_paths $unit] {
    lassign $entry slack depth start_pin end_pin
    puts $report [format "%-14s %10.1f %6d  %s -> %s" $unit $slack $depth $start_pin $end_pin]
  }
}
close $report
