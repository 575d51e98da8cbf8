set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set period $::env(SYNTH_PERIOD)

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
  dict set units $instance $module
  read_verilog $out/netlist/$instance.v
}
close $units_file
link_design $top
read_sdc syn/constraints.sdc
set_false_path -from [get_ports rst_ni]
set sdc_file [open syn/constraints.sdc]
set sdc_text [read $sdc_file]
close $sdc_file
if {![regexp {set_clock_uncertainty (\d+)} $sdc_text -> uncertainty]} {
  error "constraints.sdc: no clock uncertainty"
}

# BOUNDARY TIME PER PORT BIT
# A boundary bit gets the arrival time of its worst path plus a share of that
# path's slack, and each side keeps one clock uncertainty because both are laid
# out with it. The rest of the slack first gives each side up to 200 ps for
# the wires and buffers that layout adds whatever the logic depth, and what is
# left is shared in proportion to the delay on each side. A bit with no
# constrained path gets no time.
set layout_margin 200

proc boundary_time {pin_name direction} {
  global period uncertainty layout_margin
  set arrival -1
  set slack inf
  foreach pin [get_pins -quiet -of_objects [get_nets -quiet $pin_name]] {
    if {[get_property $pin is_hierarchical] || [get_property $pin direction] ne $direction} {
      continue
    }
    set pin_slack [get_property $pin slack_max]
    if {![string is double -strict $pin_slack] || $pin_slack > 1e20} {
      continue
    }
    foreach edge {rise fall} {
      set pin_arrival [get_property $pin arrival_max_$edge]
      if {[string is double -strict $pin_arrival] && abs($pin_arrival) < 1e20
          && $pin_arrival > $arrival} {
        set arrival $pin_arrival
      }
    }
    if {$pin_slack < $slack} {
      set slack $pin_slack
    }
  }
  if {$arrival < 0 || $slack eq "inf"} {
    return ""
  }
  set path_delay [expr {max($period - $uncertainty - $slack, 1.0)}]
  set spare [expr {$slack - $uncertainty}]
  if {$spare <= 2 * $layout_margin} {
    set shared [expr {$spare / 2}]
  } else {
    set shared [expr {$layout_margin + ($spare - 2 * $layout_margin) * min($arrival / $path_delay, 1.0)}]
  }
  return [expr {$arrival + $uncertainty + $shared}]
}

# PORT TIMES PER UNIT MODULE
# An input takes the latest time of its bits and an output the earliest.
file mkdir $out/budgets
dict for {instance module} $units {
  set times [dict create]
  foreach pin [get_pins $instance/*] {
    set bit [get_name $pin]
    regsub {\[\d+\]$} $bit {} port
    if {$port in {clk_i rst_ni}} {
      continue
    }
    set direction [get_property $pin direction]
    # Inputs are read at their loads inside the unit, outputs at their drivers
    set time [boundary_time $instance/$bit \
                [expr {$direction eq "input" ? "input" : "output"}]]
    if {$time eq ""} {
      continue
    }
    if {![dict exists $times $port]} {
      dict set times $port [list $direction $time]
    } elseif {$direction eq "input"} {
      dict set times $port [list $direction [expr {max([lindex [dict get $times $port] 1], $time)}]]
    } else {
      dict set times $port [list $direction [expr {min([lindex [dict get $times $port] 1], $time)}]]
    }
  }
  set budget [open $out/budgets/$module.tcl w]
  puts $budget "set port_times {"
  foreach port [lsort [dict keys $times]] {
    lassign [dict get $times $port] direction time
    puts $budget [format "  %-24s %6.0f" $port $time]
  }
  puts $budget "}"
  close $budget
}
