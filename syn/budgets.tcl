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

# BOUNDARY WINDOW PER PORT BIT
# A bit has the arrival time of its worst path at the boundary and that path's
# slack. Its boundary time must leave one clock uncertainty to the launch side
# and fit the capture side before the path's required time, so it lies between
# the arrival plus the uncertainty and the arrival plus the slack. A bit with
# no constrained path has no window.
proc bit_window {pin_name direction} {
  global uncertainty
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
  return [list [expr {$arrival + $uncertainty}] [expr {$arrival + $slack}]]
}

# BOUNDARY TIME IN A WINDOW
# Each side first gets up to 200 ps of the window for the wires and buffers
# that layout adds whatever the logic depth, and the rest is shared in
# proportion to the time spent before and after the window.
set layout_margin 200

proc window_time {earliest latest} {
  global period layout_margin
  set spare [expr {$latest - $earliest}]
  if {$spare <= 2 * $layout_margin} {
    return [expr {$earliest + $spare / 2}]
  }
  set before [expr {max($earliest, 1.0)}]
  set after [expr {max($period - $latest, 1.0)}]
  return [expr {$earliest + $layout_margin + ($spare - 2 * $layout_margin) * $before / ($before + $after)}]
}

# PORT TIMES PER UNIT MODULE
# A bus gets one time in the window common to its bits. Where the bits have no
# common window (a late bit with a short path beside an early bit with a deep
# one), every bit gets a time of its own.
file mkdir $out/budgets
dict for {instance module} $units {
  set windows [dict create]
  foreach pin [get_pins $instance/*] {
    set bit [get_name $pin]
    regsub {\[\d+\]$} $bit {} port
    if {$port in {clk_i rst_ni}} {
      continue
    }
    # Inputs are read at their loads inside the unit, outputs at their drivers
    set window [bit_window $instance/$bit [get_property $pin direction]]
    if {$window ne ""} {
      dict lappend windows $port [list $bit {*}$window]
    }
  }
  set times {}
  set bit_times {}
  foreach port [lsort [dict keys $windows]] {
    set earliest -inf
    set latest inf
    foreach entry [dict get $windows $port] {
      lassign $entry bit bit_earliest bit_latest
      set earliest [expr {max($earliest, $bit_earliest)}]
      set latest [expr {min($latest, $bit_latest)}]
    }
    if {$earliest <= $latest} {
      lappend times $port [window_time $earliest $latest]
      continue
    }
    foreach entry [lsort -dictionary -index 0 [dict get $windows $port]] {
      lassign $entry bit bit_earliest bit_latest
      lappend bit_times $bit [window_time $bit_earliest $bit_latest]
    }
  }
  set budget [open $out/budgets/$module.tcl w]
  puts $budget "set port_times {"
  foreach {port time} [concat $times $bit_times] {
    puts $budget [format "  %-28s %6.0f" [list $port] $time]
  }
  puts $budget "}"
  close $budget
}
