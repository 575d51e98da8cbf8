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

# WINDOWS OF A PIECE MODULE
# A piece used more than once (the decode lanes) is laid out once, so each
# bit takes the window common to all its instances.
proc instance_windows {instances} {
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
  return $windows
}

# PORT TIMES FROM WINDOWS
# A bus gets one time in the window common to its bits, as in syn/budgets.tcl,
# and otherwise each bit gets its own. A bit whose window is closed (its
# instances have no common window, or it has less slack than one clock
# uncertainty) takes the middle of its bounds and is reported.
proc window_times {windows name} {
  set times {}
  foreach port [lsort [dict keys $windows]] {
    # A pin with a bound from a unit port but no timed path keeps the third
    dict for {bit window} [dict get $windows $port] {
      if {[lindex $window 0] < -1e20 || [lindex $window 1] > 1e20} {
        dict unset windows $port $bit
      }
    }
    if {[dict size [dict get $windows $port]] == 0} {
      continue
    }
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
        puts "window closed: $bit of $name ([format %.0f $earliest] after [format %.0f $latest])"
        lappend times $bit [expr {($earliest + $latest) / 2}]
      } else {
        lappend times $bit [window_time $earliest $latest]
      }
    }
  }
  return $times
}

set base_windows [dict create]
dict for {base instances} $base_instances {
  dict set base_windows $base [instance_windows $instances]
}

# FEEDTHROUGHS
# A port of a piece wired straight to a pin of a cut instance is one net, so
# both take the window common to the two. A unit input wired straight to a cut
# pin keeps the unit's time, and the cut pin's window starts there.
set unit_times {}
set port_times {}
source syn/budgets/$unit.tcl
set unit_times $port_times

proc merge_windows {base_a bit_a base_b bit_b} {
  global base_windows
  regsub {\[\d+\]$} $bit_a {} port_a
  regsub {\[\d+\]$} $bit_b {} port_b
  set windows {}
  foreach {base port bit} [list $base_a $port_a $bit_a $base_b $port_b $bit_b] {
    if {[dict exists $base_windows $base $port $bit]} {
      lappend windows [dict get $base_windows $base $port $bit]
    }
  }
  if {[llength $windows] == 0} {
    return
  }
  set earliest -inf
  set latest inf
  foreach window $windows {
    set earliest [expr {max($earliest, [lindex $window 0])}]
    set latest [expr {min($latest, [lindex $window 1])}]
  }
  dict set base_windows $base_a $port_a $bit_a [list $earliest $latest]
  dict set base_windows $base_b $port_b $bit_b [list $earliest $latest]
}

proc clamp_window {base bit time direction} {
  global base_windows
  regsub {\[\d+\]$} $bit {} port
  set earliest -inf
  set latest inf
  if {[dict exists $base_windows $base $port $bit]} {
    lassign [dict get $base_windows $base $port $bit] earliest latest
  }
  if {$direction eq "input"} {
    set earliest [expr {max($earliest, $time)}]
  } else {
    set latest [expr {min($latest, $time)}]
  }
  dict set base_windows $base $port $bit [list $earliest $latest]
}

set piece_instances [dict create]
dict for {module instance} $module_instance {
  dict set piece_instances $instance [dict get $module_base $module]
}
foreach round {1 2} {
  foreach parent [concat [list ""] [dict keys $piece_instances]] {
    set cells [expr {$parent eq "" ? [get_cells *] : [get_cells $parent/*]}]
    foreach cell $cells {
      set module [get_property $cell ref_name]
      if {![dict exists $module_base $module]} {
        continue
      }
      set child [get_full_name $cell]
      set child_base [dict get $module_base $module]
      foreach pin [get_pins $child/*] {
        set bit [string range [get_full_name $pin] [expr {[string length $child] + 1}] end]
        set direction [get_property $pin direction]
        set net [get_full_name [get_nets -of_objects $pin]]
        if {$parent eq ""} {
          set port [get_ports -quiet $net]
          if {[llength $port] == 0 || [get_property $port direction] ne $direction} {
            continue
          }
          regsub {\[\d+\]$} $net {} unit_port
          foreach key [list $net $unit_port] {
            if {[dict exists $unit_times $key]} {
              clamp_window $child_base $bit [dict get $unit_times $key] $direction
              break
            }
          }
        } elseif {[string first $parent/ $net] == 0} {
          set parent_bit [string range $net [expr {[string length $parent] + 1}] end]
          set parent_pin [get_pins -quiet $parent/$parent_bit]
          if {[llength $parent_pin] == 0 || [get_property $parent_pin direction] ne $direction} {
            continue
          }
          merge_windows [dict get $piece_instances $parent] $parent_bit $child_base $bit
        }
      }
    }
  }
}

set base_times [dict create]
dict for {base windows} $base_windows {
  dict set base_times $base [window_times $windows $base]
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
