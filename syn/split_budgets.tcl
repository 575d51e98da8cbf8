# Port budgets of the layout pieces of one unit.
set unit $::env(SPLIT_UNIT)
set out $::env(SPLIT_OUT)
set pieces $::env(SPLIT_PIECES)
set period $::env(SYNTH_PERIOD)

# READ AND LINK
foreach lib [concat $::env(SYNTH_STDCELL_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $unit
read_sdc syn/constraints.sdc
set_false_path -from [get_ports rst_ni]
set sdc_file [open syn/constraints.sdc]
set sdc_text [read $sdc_file]
close $sdc_file
if {![regexp {set_clock_uncertainty (\d+)} $sdc_text -> uncertainty]} {
  error "constraints.sdc: no clock uncertainty"
}

# KEPT MODULES AND THEIR INSTANCES
set module_base [dict create]
set path_module [dict create]
set modules_file [open $out/modules.txt]
foreach line [split [string trim [read $modules_file]] "\n"] {
  if {[llength $line] != 3} {
    error "modules.txt: cannot parse '$line'"
  }
  lassign $line module base path
  dict set module_base $module $base
  dict set path_module $path $module
}
close $modules_file

set base_instances [dict create]
set module_instance [dict create]
foreach cell [get_cells -hierarchical *] {
  set module [get_property $cell ref_name]
  if {[dict exists $module_base $module]} {
    dict lappend base_instances [dict get $module_base $module] [get_full_name $cell]
    dict set module_instance $module [get_full_name $cell]
  }
}
dict for {module base} $module_base {
  if {![dict exists $module_instance $module]} {
    error "$module has no instance after linking"
  }
}

# BOUNDARY WINDOW PER PORT BIT
# Same window and share as syn/budgets.tcl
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

# PORT TIMES OF A PIECE MODULE
# A piece used more than once (the decode lanes) is laid out once, so each
# bit takes the window common to all its instances. A bus gets one time in
# the window common to its bits, as in syn/budgets.tcl, and otherwise each bit
# gets its own. A bit whose instances have no common window takes the middle
# of its two bounds and is reported, as does a bit with less slack than one
# clock uncertainty.
proc instance_times {instances} {
  set windows [dict create]
  foreach instance $instances {
    foreach pin [get_pins $instance/*] {
      set bit [string range [get_full_name $pin] [expr {[string length $instance] + 1}] end]
      regsub {\[\d+\]$} $bit {} port
      if {$port in {clk_i rst_ni}} {
        continue
      }
      set window [bit_window $instance/$bit [get_property $pin direction]]
      if {$window eq ""} {
        continue
      }
      lassign $window earliest latest
      if {[dict exists $windows $port $bit]} {
        lassign [dict get $windows $port $bit] old_earliest old_latest
        set earliest [expr {max($earliest, $old_earliest)}]
        set latest [expr {min($latest, $old_latest)}]
      }
      dict set windows $port $bit [list $earliest $latest]
    }
  }
  set times {}
  foreach port [lsort [dict keys $windows]] {
    set earliest -inf
    set latest inf
    dict for {bit window} [dict get $windows $port] {
      set earliest [expr {max($earliest, [lindex $window 0])}]
      set latest [expr {min($latest, [lindex $window 1])}]
    }
    if {$earliest <= $latest} {
      lappend times $port [window_time $earliest $latest]
      continue
    }
    foreach bit [lsort -dictionary [dict keys [dict get $windows $port]]] {
      lassign [dict get $windows $port $bit] earliest latest
      if {$earliest > $latest} {
        puts "window closed: $bit of [lindex $instances 0] ([format %.0f $earliest] after [format %.0f $latest])"
        lappend times $bit [expr {($earliest + $latest) / 2}]
      } else {
        lappend times $bit [window_time $earliest $latest]
      }
    }
  }
  return $times
}

set base_times [dict create]
dict for {base instances} $base_instances {
  dict set base_times $base [instance_times $instances]
}

# PIECE BUDGETS
# The unit's own logic keeps the unit's budgets at the unit's ports. The pins
# of a cut instance are ports of the piece around it, named after the instance
# and the port, with the time of the cut piece's own port on both sides.
file mkdir $out/budgets
foreach piece $pieces {
  lassign $piece name path cut
  if {$path eq "-"} {
    set instance ""
    set port_times {}
    source syn/budgets/$unit.tcl
    set times $port_times
  } else {
    set module [dict get $path_module $path]
    set instance [dict get $module_instance $module]
    set times [dict get $base_times [dict get $module_base $module]]
  }
  set cells [expr {$instance eq "" ? [get_cells *] : [get_cells $instance/*]}]
  foreach cell $cells {
    set module [get_property $cell ref_name]
    if {![dict exists $module_base $module] || [dict get $module_base $module] ni $cut} {
      continue
    }
    set cell_name [get_name $cell]
    foreach {port time} [dict get $base_times [dict get $module_base $module]] {
      lappend times ${cell_name}_$port $time
    }
  }
  set budget [open $out/budgets/$name.tcl w]
  puts $budget "set port_times {"
  foreach {port time} $times {
    puts $budget [format "  %-36s %6.0f" [list $port] $time]
  }
  puts $budget "}"
  close $budget
}
