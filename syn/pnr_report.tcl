source $::env(SCRIPTS_DIR)/load.tcl

set summary_file $::env(REPORTS_DIR)/cfe_summary.txt
file delete -force $summary_file

proc emit { line } {
  puts $line
  set channel [open $::summary_file a]
  puts $channel $line
  close $channel
}

set design $::env(DESIGN_NAME)
if {[info exists ::env(CFE_PIECE)] && $::env(CFE_PIECE) ne ""} {
  set design $::env(CFE_PIECE)
}

proc fail { message } {
  global design
  emit "design $design"
  emit "  error: $message"
  emit "  result FAIL"
  exit 1
}

proc need_file { path } {
  if { ![file exists $path] } {
    fail "missing $path"
  }
  return $path
}

# ROUTED DESIGN
need_file $::env(RESULTS_DIR)/6_final.odb
need_file $::env(RESULTS_DIR)/6_final.sdc
load_design 6_final.odb 6_final.sdc
read_spef [need_file $::env(RESULTS_DIR)/6_final.spef]
if { [llength [all_clocks]] == 0 } {
  fail "no clock in 6_final.sdc"
}
set_propagated_clock [all_clocks]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# CELLS AND AREA
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { [$master isBlock] } {
    incr macros
  } elseif { $type == "CORE" || [string match "CORE_TIE*" $type] } {
    incr cells
  } else {
    continue
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}

# ROUTED NETS
# A net with a single pin needs no wire, so only nets joining two or more pins count.
set nets 0
set routed 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] != "NULL" } {
    incr routed
  }
}

# ROUTER DRC
set drc_file [open [need_file $::env(REPORTS_DIR)/5_route_drc.rpt]]
set drc 0
while { [gets $drc_file line] >= 0 } {
  if { [regexp {^violation type: } $line] } {
    incr drc
  } elseif { ![regexp {^\s*(srcs:|bbox =|$)} $line] } {
    fail "cannot parse 5_route_drc.rpt line: $line"
  }
}
close $drc_file

set log_file [open [need_file $::env(LOG_DIR)/5_2_route.log]]
set log_drc ""
while { [gets $log_file line] >= 0 } {
  if { [regexp {DRT-0199\]\s+Number of violations = (\d+)} $line -> count] } {
    set log_drc $count
  }
}
close $log_file
if { $log_drc == "" } {
  fail "no violation count in 5_2_route.log"
}
if { $log_drc != $drc } {
  fail "5_2_route.log counts $log_drc violations, 5_route_drc.rpt $drc"
}

# TIMING PER CORNER
set ok [expr { $routed == $nets && $drc == 0 }]
set paths_file $::env(REPORTS_DIR)/cfe_failing_paths.rpt
file delete -force $paths_file
set rows {}
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set wns [worst_slack -corner $corner $min_max]
    set tns [total_negative_slack -corner $corner $min_max]
    if { ![string is double -strict $wns] || ![string is double -strict $tns] } {
      fail "no $check slack at corner $corner"
    }
    # An unconstrained design reports an infinite worst slack
    if { $wns > 1e20 } {
      fail "no constrained $check path at corner $corner"
    }
    lappend rows [format "  %-3s %-6s worst %10.1f ps  TNS %12.1f ps" $corner $check $wns $tns]
    if { $wns < 0 } {
      set ok 0
      sta::redirect_file_append_begin $paths_file
      puts "$corner $check"
      report_checks -corner $corner -path_delay [string range $min_max 1 end] \
        -group_path_count 10 -endpoint_path_count 1 -fields {fanout}
      sta::redirect_file_end
    }
  }
}

# SUMMARY
emit "design $design"
emit [format "  cells %d  macros %d  area %.1f um2" $cells $macros $area]
emit "  routed nets $routed of $nets"
emit "  router DRC violations $drc"
foreach row $rows {
  emit $row
}
if { !$ok } {
  emit "  result FAIL"
  exit 1
}
emit "  result PASS"
